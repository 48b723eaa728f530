// Map layout checks of the burst assembly

`include "gd_fv.svh"

module gd_map_sva
  import gd_pkg::*;
  import gd_fv_pkg::*;
(
  input logic                           clk_i,
  input logic                           rst_ni,
  input profile_t    [NumProfiles-1:0]  head_profiles_i,
  input words_t                         head_frame_len_i,
  input words_t                         dyn_start_i,
  input logic                           push_i,
  input logic                           push_last_i,
  input logic        [63:0]             push_data_i
);

  // Follow the beats of each map as the assembly queues them
  map_header_t header;
  grant_desc_t grant;
  profile_t    profile;
  line_t       burst_start;
  line_t       grant_end;

  assign header      = map_header_t'(push_data_i);
  assign grant       = grant_desc_t'(push_data_i);
  assign profile     = profile_at(head_profiles_i, grant.profile);
  assign burst_start = line_t'(grant.start) - overhead_of(profile);
  assign grant_end   = line_t'(grant.start) + wire_of(grant.size, profile.fec);

  logic   in_map_q;
  logic   any_q;
  line_t  end_q;
  onu_t   onu_q;
  count_t left_q;
  logic   win_q;
  line_t  dyn_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_map_q <= 1'b0;
      any_q    <= 1'b0;
      end_q    <= '0;
      onu_q    <= '0;
      left_q   <= '0;
      win_q       <= 1'b0;
      dyn_start_q <= '0;
    end else if (push_i) begin
      in_map_q <= !push_last_i;
      if (!in_map_q) begin
        any_q       <= 1'b0;
        end_q       <= '0;
        left_q      <= header.grant_count;
        win_q       <= 1'b0;
        dyn_start_q <= line_t'(dyn_start_i);
      end else begin
        any_q  <= 1'b1;
        end_q  <= grant_end;
        onu_q  <= grant.onu;
        left_q <= left_q - 1'b1;
        if (grant.kind == GrantWindow) begin
          win_q <= 1'b1;
        end
      end
    end
  end

  logic grant_push;

  assign grant_push = push_i && in_map_q;

  // Every map is a header and its grants, and the last beat ends it. A dropped map is one
  // truncation marker.
  `GD_FV_ASSERT(a_fv_header_first, push_i && !in_map_q,
                ((header.dtype == DescMapHeader) && (push_last_i == (header.grant_count == '0))) ||
                ((header.dtype == DescMapTruncated) && push_last_i), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_grant_count, grant_push,
                (grant.dtype == DescGrant) && (left_q != '0) && (push_last_i == (left_q == count_t'(1))),
                clk_i, rst_ni)

  // Bursts never overlap, the guard included, and stay inside the frame
  `GD_FV_ASSERT(a_fv_burst_apart, grant_push && grant.burst_first,
                (line_t'(grant.start) >= overhead_of(profile)) && (!any_q || (burst_start >= end_q)),
                clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_burst_joined, grant_push && !grant.burst_first,
                any_q && (line_t'(grant.start) == end_q) && (grant.onu == onu_q), clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_in_frame, grant_push, grant_end <= line_t'(head_frame_len_i), clk_i, rst_ni)

  // A window is alone from its start to ds(k), so the extra report slots and the dynamic grants
  // start their bursts at or after ds(k)
  `GD_FV_ASSERT(a_fv_win_span, grant_push && grant.burst_first && win_q,
                burst_start >= dyn_start_q, clk_i, rst_ni)
  `GD_FV_ASSERT(a_fv_profile, grant_push, 32'(grant.profile) < NumProfiles, clk_i, rst_ni)

endmodule
