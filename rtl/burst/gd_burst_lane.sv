// Burst builder record lane

`include "gd_assert.svh"

module gd_burst_lane
  import gd_pkg::*;
  import gd_burst_pkg::*;
#(
  parameter int unsigned NUM_ONUS = 256,
  parameter int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned Slots = NUM_ALLOCS / 2,
  localparam int unsigned SlotW = $clog2(Slots),
  localparam int unsigned OnuIdxW = $clog2(NUM_ONUS)
) (
  input logic clk_i,
  input logic rst_ni,

  // Job start
  input logic clear_i,

  // Record append
  input  logic                    add_valid_i,
  input  logic                    add_idle_i,
  input  logic      [OnuIdxW-1:0] add_list_i,
  input  lane_rec_t               add_rec_i,
  output logic                    busy_o,

  // List heads and tails, one cycle after the read
  input  logic               list_read_i,
  input  logic [OnuIdxW-1:0] list_read_onu_i,
  output logic [  SlotW-1:0] list_head_o,
  output logic [  SlotW-1:0] list_tail_o,

  // Records with their successor, one cycle after the read
  input  logic                  rec_read_i,
  input  logic      [SlotW-1:0] rec_read_addr_i,
  output lane_rec_t             rec_o,
  output logic      [SlotW-1:0] rec_next_o,

  // Lists that hold records
  output logic [NUM_ONUS-1:0] onu_busy_o,
  input  logic                visit_i,
  input  logic [ OnuIdxW-1:0] visit_onu_i,
  output logic                idle_busy_o,
  output logic [   SlotW-1:0] idle_head_o,
  output logic [   SlotW-1:0] idle_tail_o
);

  typedef struct packed {
    logic [SlotW-1:0] head;
    logic [SlotW-1:0] tail;
  } ends_t;

  logic  [     SlotW:0] count_q;
  logic                 full;
  logic                 store;

  logic                 link_valid_q;
  logic                 link_idle_q;
  logic  [ OnuIdxW-1:0] link_list_q;
  logic  [   SlotW-1:0] link_slot_q;

  logic                 fwd_valid_q;
  logic  [ OnuIdxW-1:0] fwd_list_q;
  ends_t                fwd_ends_q;

  logic  [NUM_ONUS-1:0] busy_q;
  logic                 idle_busy_q;
  ends_t                idle_ends_q;

  ends_t                table_rdata;
  ends_t                old_ends;
  ends_t                new_ends;
  logic                 old_busy;
  logic                 table_read;
  logic  [ OnuIdxW-1:0] table_raddr;
  logic                 table_write;
  logic                 next_write;

  // Append at the slot count
  assign full  = (count_q == (SlotW + 1)'(Slots));
  assign store = add_valid_i & ~full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      link_valid_q <= 1'b0;
      link_idle_q  <= 1'b0;
      link_list_q  <= '0;
      link_slot_q  <= '0;
    end else begin
      if (clear_i) begin
        count_q <= '0;
      end else if (store) begin
        count_q <= count_q + 1'b1;
      end
      link_valid_q <= store;
      if (store) begin
        link_idle_q <= add_idle_i;
        link_list_q <= add_list_i;
        link_slot_q <= count_q[SlotW-1:0];
      end
    end
  end

  assign busy_o      = link_valid_q;

  // Read the list ends for an append or for the walk
  assign table_read  = (store & ~add_idle_i) | list_read_i;
  assign table_raddr = store ? add_list_i : list_read_onu_i;

  // Take the ends of the list, forwarding the append of the previous cycle
  always_comb begin
    old_busy = link_idle_q ? idle_busy_q : busy_q[link_list_q];
    if (link_idle_q) begin
      old_ends = idle_ends_q;
    end else if (fwd_valid_q && (fwd_list_q == link_list_q)) begin
      old_ends = fwd_ends_q;
    end else begin
      old_ends = table_rdata;
    end
    new_ends.tail = link_slot_q;
    new_ends.head = old_busy ? old_ends.head : link_slot_q;
  end

  assign table_write = link_valid_q & ~link_idle_q;
  assign next_write  = link_valid_q & old_busy;

  // Mark lists that hold records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= '0;
      idle_busy_q <= 1'b0;
      idle_ends_q <= '0;
      fwd_valid_q <= 1'b0;
      fwd_list_q  <= '0;
      fwd_ends_q  <= '0;
    end else begin
      if (clear_i) begin
        busy_q      <= '0;
        idle_busy_q <= 1'b0;
      end else begin
        if (table_write) begin
          busy_q[link_list_q] <= 1'b1;
        end
        if (visit_i) begin
          busy_q[visit_onu_i] <= 1'b0;
        end
        if (link_valid_q && link_idle_q) begin
          idle_busy_q <= 1'b1;
          idle_ends_q <= new_ends;
        end
      end
      fwd_valid_q <= table_write;
      if (table_write) begin
        fwd_list_q <= link_list_q;
        fwd_ends_q <= new_ends;
      end
    end
  end

  assign onu_busy_o  = busy_q;
  assign idle_busy_o = idle_busy_q;
  assign idle_head_o = idle_ends_q.head;
  assign idle_tail_o = idle_ends_q.tail;

  // List ends per ONU
  gd_ram_1r1w #(
    .DEPTH(NUM_ONUS),
    .WIDTH(2 * SlotW)
  ) u_ends (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .read_i (table_read),
    .raddr_i(table_raddr),
    .rdata_o(table_rdata),
    .write_i(table_write),
    .waddr_i(link_list_q),
    .wdata_i(new_ends)
  );

  assign list_head_o = table_rdata.head;
  assign list_tail_o = table_rdata.tail;

  // Records in arrival order of the lane
  gd_ram_1rw #(
    .DEPTH(Slots),
    .WIDTH($bits(lane_rec_t))
  ) u_records (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (store | rec_read_i),
    .write_i(store),
    .addr_i (store ? count_q[SlotW-1:0] : rec_read_addr_i),
    .wdata_i(add_rec_i),
    .rdata_o(rec_o)
  );

  // Successor of each record in its list
  gd_ram_1rw #(
    .DEPTH(Slots),
    .WIDTH(SlotW)
  ) u_next (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (next_write | rec_read_i),
    .write_i(next_write),
    .addr_i (next_write ? old_ends.tail : rec_read_addr_i),
    .wdata_i(link_slot_q),
    .rdata_o(rec_next_o)
  );

  // Port sharing checks
  `GD_ASSERT(a_no_overflow, add_valid_i |-> !full, clk_i, rst_ni)
  `GD_ASSERT(a_append_alone, add_valid_i |-> !(list_read_i || rec_read_i || visit_i), clk_i, rst_ni)
  `GD_ASSERT(a_link_alone, link_valid_q |-> !(list_read_i || rec_read_i || visit_i), clk_i, rst_ni)
  `GD_ASSERT(a_clear_alone, clear_i |-> !(add_valid_i || link_valid_q), clk_i, rst_ni)

endmodule
