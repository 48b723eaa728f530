// Map RAM and assembly for equivalence proofs

module gd_burst_asm_map
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter  int unsigned PORT        = 0,
  parameter  int unsigned NUM_ONUS    = 4,
  parameter  int unsigned NUM_ALLOCS  = 4,
  localparam int unsigned PieceCountW = $clog2(NUM_ALLOCS + MaxCycleFrames + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Placed pieces
  input  logic       map_write_i,
  input  map_entry_t map_entry_i,
  output logic       map_room_o,

  // Oldest cycle context
  input  logic                                         head_valid_i,
  input  logic                                         head_rate_on_i,
  input  logic   [               2:0]                  head_frames_i,
  input  logic   [               2:0]                  head_seen_i,
  input  frame_t [MaxCycleFrames-1:0]                  head_frame_num_i,
  input  logic                                         head_placed_i,
  input  logic   [MaxCycleFrames-1:0][PieceCountW-1:0] head_count_i,
  input  logic                                         head_job_done_i,
  input  logic                                         head_newer_i,
  output logic                                         retire_o,

  // Calendar grants
  input  cal_grant_t                cal_grant_i,
  input  logic                      cal_grant_valid_i,
  output logic                      cal_grant_ready_o,
  input  logic       [NUM_ONUS-1:0] onu_awake_i,

  // Map stream
  output logic [63:0] map_tdata_o,
  output logic        map_tvalid_o,
  input  logic        map_tready_i,
  output logic        map_tlast_o
);

  logic                   map_read;
  logic                   map_read_grant;
  logic                   map_read_valid;
  map_entry_t             map_read_entry;
  logic                   map_skip;
  logic [PieceCountW-1:0] map_skip_count;

  // Connect the two as the burst builder does
  gd_burst_map #(
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_map (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_i     (map_write_i),
    .entry_i     (map_entry_i),
    .room_o      (map_room_o),
    .read_i      (map_read),
    .read_grant_o(map_read_grant),
    .read_valid_o(map_read_valid),
    .entry_o     (map_read_entry),
    .skip_i      (map_skip),
    .skip_count_i(map_skip_count)
  );

  gd_burst_asm #(
    .PORT      (PORT),
    .NUM_ONUS  (NUM_ONUS),
    .NUM_ALLOCS(NUM_ALLOCS)
  ) u_asm (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .head_valid_i    (head_valid_i),
    .head_rate_on_i  (head_rate_on_i),
    .head_frames_i   (head_frames_i),
    .head_seen_i     (head_seen_i),
    .head_frame_num_i(head_frame_num_i),
    .head_placed_i   (head_placed_i),
    .head_count_i    (head_count_i),
    .head_job_done_i (head_job_done_i),
    .head_newer_i    (head_newer_i),
    .retire_o        (retire_o),
    .map_read_o      (map_read),
    .map_read_grant_i(map_read_grant),
    .map_read_valid_i(map_read_valid),
    .map_entry_i     (map_read_entry),
    .map_skip_o      (map_skip),
    .map_skip_count_o(map_skip_count),
    .cal_grant_i      (cal_grant_i),
    .cal_grant_valid_i(cal_grant_valid_i),
    .cal_grant_ready_o(cal_grant_ready_o),
    .onu_awake_i      (onu_awake_i),
    .map_tdata_o     (map_tdata_o),
    .map_tvalid_o    (map_tvalid_o),
    .map_tready_i    (map_tready_i),
    .map_tlast_o     (map_tlast_o)
  );

endmodule
