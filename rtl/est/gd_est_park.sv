// Parked-entry lists

`include "gd_assert.svh"

module gd_est_park #(
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned Half       = NUM_ALLOCS / 2,
  localparam int unsigned PosW       = $clog2(Half),
  localparam int unsigned OnuIdxW    = $clog2(NUM_ONUS)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                start_i,
  input  logic                all_i,
  input  logic                clear_i,
  input  logic [NUM_ONUS-1:0] onu_gather_i,
  input  logic [         1:0] push_i,
  input  logic [    PosW-1:0] push_pos_i  [2],
  input  logic [ OnuIdxW-1:0] push_onu_i  [2],
  output logic [         1:0] ret_o,
  output logic [    PosW-1:0] ret_pos_o   [2],
  output logic                busy_o,
  output logic                done_o
);

  // Link word of the next-entry RAM
  typedef struct packed {
    logic            valid;
    logic [PosW-1:0] pos;
  } link_t;

  typedef enum logic {
    ReturnIdle = 1'b0,
    ReturnRun  = 1'b1
  } return_e;

  return_e                              state_q;
  logic    [NUM_ONUS-1:0]               gather_last_q;
  logic    [NUM_ONUS-1:0]               wake_set_q;
  logic    [NUM_ONUS-1:0]               wake_set;
  logic    [         1:0][NUM_ONUS-1:0] listed_q;
  logic                                 walk_needed;
  logic                                 finish;

  // ONUs that woke since the last gather and have parked entries
  assign wake_set    = onu_gather_i & ~gather_last_q & (listed_q[0] | listed_q[1]);
  assign walk_needed = start_i && !all_i && (wake_set != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_last_q <= '1;
      wake_set_q    <= '0;
    end else if (start_i) begin
      gather_last_q <= onu_gather_i;
      wake_set_q    <= wake_set;
    end
  end

  // Visit the woken ONUs in ascending order
  logic               onu_valid;
  logic [OnuIdxW-1:0] onu_pos;
  logic               onu_busy;
  logic               onu_take;

  gd_est_bitmap #(
    .WIDTH(NUM_ONUS)
  ) u_onus (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .bits_i     (wake_set_q),
    .start_i    (walk_needed),
    .start_pos_i('0),
    .take_i     (onu_take),
    .valid_o    (onu_valid),
    .pos_o      (onu_pos),
    .busy_o     (onu_busy)
  );

  // Chain state of each half: a head word or a link word is due this cycle
  logic  [     1:0]           chain_q;
  logic  [     1:0]           from_head_q;
  logic  [     1:0]           cur_ok;
  logic  [PosW-1:0]           cur_pos     [2];
  logic  [     1:0][PosW-1:0] head_rdata;
  link_t [     1:0]           link_rdata;
  logic                       chains_idle;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      cur_ok[h]  = chain_q[h] && (from_head_q[h] || link_rdata[h].valid);
      cur_pos[h] = from_head_q[h] ? head_rdata[h] : link_rdata[h].pos;
    end
  end

  assign chains_idle = (cur_ok == '0);
  assign onu_take    = (state_q == ReturnRun) && chains_idle && onu_valid;
  assign finish      = (state_q == ReturnRun) && chains_idle && !onu_busy;
  assign ret_o       = (state_q == ReturnRun) ? cur_ok : '0;
  assign ret_pos_o   = cur_pos;
  assign busy_o      = (state_q == ReturnRun);
  assign done_o      = (start_i && !walk_needed) || finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ReturnIdle;
      chain_q     <= '0;
      from_head_q <= '0;
    end else begin
      if (walk_needed) begin
        state_q <= ReturnRun;
      end else if (finish) begin
        state_q <= ReturnIdle;
      end
      for (int h = 0; h < 2; h++) begin
        if (onu_take) begin
          chain_q[h]     <= listed_q[h][onu_pos];
          from_head_q[h] <= 1'b1;
        end else begin
          chain_q[h]     <= cur_ok[h];
          from_head_q[h] <= 1'b0;
        end
      end
    end
  end

  // Push pipeline and RAMs of each half
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic                push_q;
    logic  [   PosW-1:0] push_pos_q;
    logic  [OnuIdxW-1:0] push_onu_q;
    logic                last_q;
    logic  [   PosW-1:0] last_pos_q;
    logic  [OnuIdxW-1:0] last_onu_q;
    link_t               link_wdata;
    logic                head_read;
    logic  [OnuIdxW-1:0] head_raddr;

    // Read the head of the parking ONU, then link the entry in front of it. A push of the
    // same ONU in the cycle before wrote the head while it was read, so take its position.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_q <= 1'b0;
        last_q <= 1'b0;
      end else begin
        push_q <= push_i[h];
        last_q <= push_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_i[h]) begin
        push_pos_q <= push_pos_i[h];
        push_onu_q <= push_onu_i[h];
      end
      if (push_q) begin
        last_pos_q <= push_pos_q;
        last_onu_q <= push_onu_q;
      end
    end

    always_comb begin
      link_wdata.valid = listed_q[h][push_onu_q];
      link_wdata.pos   = (last_q && (last_onu_q == push_onu_q)) ? last_pos_q : head_rdata[h];
    end

    // Share the head read port between pushes and the walk, which never meet
    assign head_read  = push_i[h] || onu_take;
    assign head_raddr = onu_take ? onu_pos : push_onu_i[h];

    gd_ram_1r1w #(
      .DEPTH(NUM_ONUS),
      .WIDTH(PosW)
    ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (head_read),
      .raddr_i(head_raddr),
      .rdata_o(head_rdata[h]),
      .write_i(push_q),
      .waddr_i(push_onu_q),
      .wdata_i(push_pos_q)
    );

    gd_ram_1r1w #(
      .DEPTH(Half),
      .WIDTH($bits(link_t))
    ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .read_i (ret_o[h]),
      .raddr_i(cur_pos[h]),
      .rdata_o(link_rdata[h]),
      .write_i(push_q),
      .waddr_i(push_pos_q),
      .wdata_i(link_wdata)
    );

    // Mark the ONUs with entries in this half's list
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        listed_q[h] <= '0;
      end else if (clear_i) begin
        listed_q[h] <= '0;
      end else begin
        if (onu_take) begin
          listed_q[h][onu_pos] <= 1'b0;
        end
        if (push_q) begin
          listed_q[h][push_onu_q] <= 1'b1;
        end
      end
    end

    // Half checks
    `GD_ASSERT(a_push_not_in_walk, push_i[h] |-> (state_q == ReturnIdle) && !start_i, clk_i, rst_ni)
    `GD_ASSERT(a_link_not_in_walk, push_q |-> (state_q == ReturnIdle), clk_i, rst_ni)
    `GD_ASSERT(a_clear_no_push, clear_i |-> !push_q, clk_i, rst_ni)
  end

  // Walk checks
  `GD_ASSERT_PARAM(a_sizes_param, NUM_ONUS >= 4 && NUM_ALLOCS >= 8)
  `GD_ASSERT(a_start_idle, start_i |-> (state_q == ReturnIdle), clk_i, rst_ni)
  `GD_ASSERT(a_clear_idle, clear_i |-> (state_q == ReturnIdle), clk_i, rst_ni)
  `GD_ASSERT(a_take_listed, onu_take |-> (listed_q[0][onu_pos] || listed_q[1][onu_pos]), clk_i,
             rst_ni)

endmodule
