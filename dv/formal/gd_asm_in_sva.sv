// Input contracts of the burst assembly

`include "gd_fv.svh"

module gd_asm_in_sva
  import gd_pkg::*;
  import gd_fv_pkg::*;
#(
  parameter bit          ASSUME   = 1'b0,
  parameter int unsigned NUM_ONUS = 256
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input profile_t    [NumProfiles-1:0]   head_profiles_i,
  input words_t                          head_frame_len_i,
  input logic        [7:0]               head_report_words_i,
  input words_t                          dyn_start_i,
  input win_grant_t                      win_i,
  input logic        [1:0]               map_idx_i,
  input logic                            map_start_i,
  input logic                            emit_start_i,
  input logic                            map_read_valid_i,
  input logic        [1:0]               piece_frame_i,
  input onu_t                            piece_onu_i,
  input profile_idx_t                    piece_profile_i,
  input logic                            piece_burst_first_i,
  input words_t                          piece_start_i,
  input words_t                          piece_size_i,
  input words_t                          piece_trim_i,
  input cal_grant_t                      cal_grant_i,
  input logic                            cal_grant_valid_i,
  input logic                            cal_grant_ready_o,
  input logic        [NUM_ONUS-1:0]      onu_awake_i,
  input rep_grant_t                      rep_grant_i,
  input logic                            rep_grant_valid_i,
  input logic                            rep_grant_ready_o
);

  // Calendar grants, planned report slots and the window lie in this order from word 0
  profile_t cal_profile;
  profile_t rep_profile;
  profile_t win_profile;
  logic     cal_take;
  logic     rep_take;
  line_t    cal_first;
  line_t    cal_end;
  line_t    rep_first;
  line_t    rep_end;
  line_t    win_first;
  line_t    win_end;

  assign cal_take    = cal_grant_valid_i && cal_grant_ready_o && !cal_grant_i.last;
  assign rep_take    = rep_grant_valid_i && rep_grant_ready_o && !rep_grant_i.last;
  assign cal_profile = profile_at(head_profiles_i, cal_grant_i.profile);
  assign rep_profile = profile_at(head_profiles_i, rep_grant_i.profile);
  assign win_profile = head_profiles_i[0];
  assign cal_first   = line_t'(cal_grant_i.start) - overhead_of(cal_profile);
  assign cal_end     = line_t'(cal_grant_i.start) + wire_of(cal_grant_i.size, cal_profile.fec);
  assign rep_first   = line_t'(rep_grant_i.start) - overhead_of(rep_profile);
  assign rep_end     = line_t'(rep_grant_i.start) +
                       wire_of(words_t'(head_report_words_i), rep_profile.fec);
  assign win_first   = line_t'(win_i.start) - overhead_of(win_profile);
  assign win_end     = line_t'(win_i.start) + wire_of(win_i.size, win_profile.fec);

  line_t lead_end_q;
  logic  cal_fresh_q;
  line_t cal_lead;
  logic  cal_any_q;
  onu_t  cal_onu_q;
  logic  rep_any_q;
  onu_t  rep_onu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_end_q  <= '0;
      cal_fresh_q <= 1'b1;
      cal_any_q   <= 1'b0;
      cal_onu_q   <= '0;
      rep_any_q   <= 1'b0;
      rep_onu_q   <= '0;
    end else if (map_start_i) begin
      lead_end_q <= '0;
      cal_any_q  <= 1'b0;
      rep_any_q  <= 1'b0;
    end else begin
      if (cal_grant_valid_i && cal_grant_ready_o) begin
        cal_fresh_q <= cal_grant_i.last;
      end
      if (cal_take) begin
        lead_end_q <= cal_end;
        cal_any_q  <= 1'b1;
        cal_onu_q  <= cal_grant_i.onu;
      end
      if (rep_take) begin
        rep_any_q <= 1'b1;
        rep_onu_q <= rep_grant_i.onu;
        if (rep_grant_i.planned) begin
          lead_end_q <= rep_end;
        end
      end
    end
  end

  // Streams hold valid and data until taken
  logic       cal_hold_q;
  cal_grant_t cal_held_q;
  logic       rep_hold_q;
  rep_grant_t rep_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_hold_q <= 1'b0;
      cal_held_q <= '0;
      rep_hold_q <= 1'b0;
      rep_held_q <= '0;
    end else begin
      cal_hold_q <= cal_grant_valid_i && !cal_grant_ready_o;
      cal_held_q <= cal_grant_i;
      rep_hold_q <= rep_grant_valid_i && !rep_grant_ready_o;
      rep_held_q <= rep_grant_i;
    end
  end

  `GD_FV_CONTRACT(c_cal_stable, cal_hold_q, cal_grant_valid_i && (cal_grant_i == cal_held_q),
                  clk_i, rst_ni)
  `GD_FV_CONTRACT(c_rep_stable, rep_hold_q, rep_grant_valid_i && (rep_grant_i == rep_held_q),
                  clk_i, rst_ni)

  // Awake bits from gd_pwr, settled for the frame before its calendar list is taken
  logic                cal_open_q;
  logic [NUM_ONUS-1:0] awake_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_open_q   <= 1'b0;
      awake_last_q <= '0;
    end else begin
      awake_last_q <= onu_awake_i;
      if (map_start_i || (cal_grant_valid_i && cal_grant_ready_o && cal_grant_i.last)) begin
        cal_open_q <= 1'b0;
      end else if (cal_grant_ready_o) begin
        cal_open_q <= 1'b1;
      end
    end
  end

  `GD_FV_CONTRACT(c_awake_stable, cal_open_q, onu_awake_i == awake_last_q, clk_i, rst_ni)

  // Calendar grants from gd_cal, each list apart from the lists before it, since the assembly
  // drops a list of an earlier frame whole
  assign cal_lead = cal_fresh_q ? '0 : lead_end_q;

  `GD_FV_CONTRACT(c_cal_apart, cal_take && cal_grant_i.burst_first,
                  (line_t'(cal_grant_i.start) >= overhead_of(cal_profile)) &&
                  (cal_first >= cal_lead), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_cal_joined, cal_take && !cal_grant_i.burst_first,
                  !cal_fresh_q && cal_any_q && (line_t'(cal_grant_i.start) == lead_end_q) &&
                  (cal_grant_i.onu == cal_onu_q), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_cal_fields, cal_take,
                  (32'(cal_grant_i.profile) < NumProfiles) && (32'(cal_grant_i.onu) < NUM_ONUS),
                  clk_i, rst_ni)

  // Report list from gd_pwr, in ascending ONU order with the planned slots after the calendar
  `GD_FV_CONTRACT(c_rep_order, rep_take, !rep_any_q || (rep_grant_i.onu > rep_onu_q), clk_i,
                  rst_ni)
  `GD_FV_CONTRACT(c_rep_fields, rep_take,
                  (32'(rep_grant_i.profile) < NumProfiles) && (32'(rep_grant_i.onu) < NUM_ONUS) &&
                  (head_report_words_i != '0), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_rep_planned, rep_take && rep_grant_i.planned,
                  (line_t'(rep_grant_i.start) >= overhead_of(rep_profile)) &&
                  (rep_first >= lead_end_q) && (rep_end <= line_t'(dyn_start_i)), clk_i, rst_ni)

  // Window grant from gd_qwin, after the planned slots and before the dynamic region
  logic list_end;

  assign list_end = rep_grant_valid_i && rep_grant_ready_o && rep_grant_i.last;

  `GD_FV_CONTRACT(c_win_place, list_end && win_i.present,
                  (line_t'(win_i.start) >= overhead_of(win_profile)) && (win_first >= lead_end_q) &&
                  (win_end <= line_t'(dyn_start_i)), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_lead_inside, list_end, lead_end_q <= line_t'(dyn_start_i), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_dyn_inside, map_start_i, dyn_start_i <= head_frame_len_i, clk_i, rst_ni)

  // Placed pieces from the packer, read in placement order in both passes
  profile_t piece_profile;
  line_t    piece_first;
  line_t    piece_end;
  line_t    piece_end_q;
  logic     piece_any_q;
  onu_t     piece_onu_q;

  assign piece_profile = profile_at(head_profiles_i, piece_profile_i);
  assign piece_first   = line_t'(piece_start_i) - overhead_of(piece_profile);
  assign piece_end     = line_t'(piece_start_i) + wire_of(piece_size_i, piece_profile.fec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_end_q <= '0;
      piece_any_q <= 1'b0;
      piece_onu_q <= '0;
    end else if (map_start_i || emit_start_i) begin
      piece_end_q <= line_t'(dyn_start_i);
      piece_any_q <= 1'b0;
    end else if (map_read_valid_i) begin
      piece_end_q <= piece_end;
      piece_any_q <= 1'b1;
      piece_onu_q <= piece_onu_i;
    end
  end

  `GD_FV_CONTRACT(c_piece_fields, map_read_valid_i,
                  (piece_frame_i == map_idx_i) && (32'(piece_profile_i) < NumProfiles) &&
                  (32'(piece_onu_i) < NUM_ONUS) && (piece_size_i != '0) &&
                  (piece_trim_i < piece_size_i), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_piece_apart, map_read_valid_i && piece_burst_first_i,
                  (line_t'(piece_start_i) >= overhead_of(piece_profile)) &&
                  (piece_first >= piece_end_q), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_piece_joined, map_read_valid_i && !piece_burst_first_i,
                  piece_any_q && (line_t'(piece_start_i) == piece_end_q) &&
                  (piece_onu_i == piece_onu_q), clk_i, rst_ni)
  `GD_FV_CONTRACT(c_piece_inside, map_read_valid_i, piece_end <= line_t'(head_frame_len_i),
                  clk_i, rst_ni)

endmodule
