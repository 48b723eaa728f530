// Indirect table access

`include "gd_assert.svh"

module gd_cfg_tables
  import gd_pkg::*;
  import gd_reg_pkg::*;
  import gd_cfg_pkg::*;
#(
  parameter  int unsigned NUM_PORTS  = 4,
  parameter  int unsigned NUM_ONUS   = 256,
  parameter  int unsigned NUM_ALLOCS = 1024,
  localparam int unsigned SlaAddrW   = $clog2(NUM_ALLOCS),
  localparam int unsigned OnuAddrW   = $clog2(NUM_ONUS),
  localparam int unsigned SlaCountW  = $clog2(NUM_ALLOCS + 1),
  localparam int unsigned IndexW     = TblSelIndexW
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                     sel_write_i,
  input  logic      [TblWords-1:0] data_write_i,
  input  data_t                    wdata_i,
  output data_t                    sel_o,
  output tbl_data_t                data_o,
  input  logic                     cmd_start_i,
  output logic                     cmd_done_o,
  output logic                     cmd_error_o,

  input  logic [NUM_PORTS-1:0] hold_i,
  output logic                 busy_o,
  output logic [NUM_PORTS-1:0] lock_o,
  output logic [NUM_PORTS-1:0] check_dirty_o,
  output logic [NUM_PORTS-1:0] check_relevant_o,
  input  logic [NUM_PORTS-1:0] check_current_i,
  input  logic [NUM_PORTS-1:0] cal_any_valid_i,

  output logic   [NUM_PORTS-1:0] over_o,
  output table_e                 over_table_o,
  output logic   [   IndexW-1:0] over_index_o,
  output logic   [NUM_PORTS-1:0] over_cal_valid_o,

  output logic        [NUM_PORTS-1:0] sla_req_o,
  output logic                        sla_write_o,
  output logic        [ SlaAddrW-1:0] sla_addr_o,
  output sla_entry_t                  sla_wdata_o,
  input  sla_entry_t  [NUM_PORTS-1:0] sla_rdata_i,
  output logic        [NUM_PORTS-1:0] onu_req_o,
  output logic                        onu_write_o,
  output logic        [ OnuAddrW-1:0] onu_addr_o,
  output onu_shadow_t                 onu_wdata_o,
  input  onu_shadow_t [NUM_PORTS-1:0] onu_rdata_i,
  output logic        [NUM_PORTS-1:0] cal_write_o,
  output cal_idx_t                    cal_index_o,
  output cal_entry_t                  cal_wdata_o,
  input  cal_entry_t  [NUM_PORTS-1:0] cal_rdata_i,

  // Valid shadow SLA entries per ONU
  output logic [NUM_PORTS-1:0]                count_req_o,
  output logic                                count_write_o,
  output logic [ OnuAddrW-1:0]                count_addr_o,
  output logic [SlaCountW-1:0]                count_wdata_o,
  input  logic [NUM_PORTS-1:0][SlaCountW-1:0] count_rdata_i
);

  localparam int unsigned TableW = TblSelTableW;
  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Table select and data registers
  logic      [TableW-1:0] sel_table_q;
  port_t                  sel_port_q;
  logic      [IndexW-1:0] sel_index_q;
  tbl_data_t              data_q;
  logic                   data_load;
  tbl_data_t              data_load_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_table_q <= '0;
      sel_port_q  <= '0;
      sel_index_q <= '0;
      data_q      <= '0;
    end else begin
      if (sel_write_i) begin
        sel_table_q <= TableW'(wdata_i >> TblSelTableLsb);
        sel_port_q  <= port_t'(wdata_i >> TblSelPortLsb);
        sel_index_q <= IndexW'(wdata_i >> TblSelIndexLsb);
      end
      for (int w = 0; w < TblWords; w++) begin
        if (data_write_i[w]) begin
          data_q[w] <= wdata_i;
        end
      end
      if (data_load) begin
        data_q <= data_load_value;
      end
    end
  end

  always_comb begin
    sel_o = '0;
    sel_o[TblSelTableLsb+:TableW] = sel_table_q;
    sel_o[TblSelPortLsb+:PortW] = sel_port_q;
    sel_o[TblSelIndexLsb+:IndexW] = sel_index_q;
  end

  assign data_o = data_q;

  // Decode the command
  logic cmd_read;
  logic cmd_write;
  logic sel_in_range;
  logic cmd_error;

  assign cmd_read  = (wdata_i == data_t'(TblCmdRead));
  assign cmd_write = (wdata_i == data_t'(TblCmdWrite));

  always_comb begin
    unique case (sel_table_q)
      TableW'(TableSla): sel_in_range = 32'(sel_index_q) < NUM_ALLOCS;
      TableW'(TableOnu): sel_in_range = 32'(sel_index_q) < NUM_ONUS;
      TableW'(TableCal): sel_in_range = 32'(sel_index_q) < CalEntries;
      default:           sel_in_range = 1'b0;
    endcase
  end

  assign cmd_error = ~(cmd_read | cmd_write) | ~sel_in_range | (32'(sel_port_q) >= NUM_PORTS);

  // Command state
  tbl_state_e                state_q;
  table_e                    table_q;
  logic       [PortIdxW-1:0] port_q;
  logic                      write_q;
  logic                      relevant_q;
  logic                      error_q;
  logic                      port_hold;
  logic                      rules_ok;
  logic                      store;

  assign port_hold = hold_i[port_q];
  assign store     = (state_q == TblWrite) & ~port_hold;

  // Entries as written
  sla_entry_t  sla_new;
  onu_shadow_t onu_new;
  cal_entry_t  cal_new;
  sla_entry_t  sla_read;
  onu_shadow_t onu_read;
  cal_entry_t  cal_read;

  assign sla_new  = sla_from_words(data_q);
  assign onu_new  = onu_from_words(data_q);
  assign cal_new  = cal_from_words(data_q);
  assign sla_read = sla_rdata_i[port_q];
  assign onu_read = onu_rdata_i[port_q];
  assign cal_read = cal_rdata_i[port_q];

  // Count the valid SLA entries of each ONU. The count of the new entry's ONU is read with its
  // ONU entry and the count of the old entry's ONU once the old entry is read. A store moves
  // the entry out of the old count and into the new one, the second of two writes following
  // in TblCount. The counts belong to the table commands alone, so a read keeps its data
  // until the next read.
  logic [SlaCountW-1:0] count_read;
  logic [SlaCountW-1:0] count_new_q;
  logic                 old_valid_q;
  onu_t                 old_onu_q;
  logic                 count_inc;
  logic                 count_dec;
  logic                 sla_checked;
  logic                 same_onu;

  assign count_read  = count_rdata_i[port_q];
  assign sla_checked = (state_q == TblData) & write_q & (table_q == TableSla);
  assign same_onu    = sla_read.valid & (sla_read.onu == sla_new.onu);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_new_q <= '0;
      old_valid_q <= 1'b0;
      old_onu_q   <= '0;
    end else if (sla_checked) begin
      count_new_q <= count_read;
      old_valid_q <= sla_read.valid;
      old_onu_q   <= sla_read.onu;
    end
  end

  assign count_inc = sla_new.valid & ~(old_valid_q & (old_onu_q == sla_new.onu));
  assign count_dec = old_valid_q & ~(sla_new.valid & (old_onu_q == sla_new.onu));

  // Check the provisioning rules against the shadow entry just read
  logic sla_ok;
  logic onu_ok;
  logic cal_ok;
  logic [SlaW:0] sla_committed;

  assign sla_committed = {1'b0, sla_new.fixed} + {1'b0, sla_new.assured};

  always_comb begin
    sla_ok = 1'b1;
    if (sla_new.valid) begin
      if (32'(sla_new.onu) >= NUM_ONUS) begin
        sla_ok = 1'b0;
      end
      if (sla_new.maximum == '0 || sla_committed > {1'b0, sla_new.maximum}) begin
        sla_ok = 1'b0;
      end
      if (2'(sla_new.elig) == 2'd3 || 2'(sla_new.timing) == 2'd3) begin
        sla_ok = 1'b0;
      end
      if (sla_new.elig != EligNone && sla_new.weight == '0) begin
        sla_ok = 1'b0;
      end
      if ((sla_new.timing == TimingDynamic) == onu_read.entry.calendar) begin
        sla_ok = 1'b0;
      end
      if (sla_new.timing != TimingDynamic &&
          (sla_new.elig != EligNone || sla_new.fixed != '0 || sla_new.assured != '0)) begin
        sla_ok = 1'b0;
      end
    end
  end

  always_comb begin
    onu_ok = 1'b1;
    if (32'(onu_new.entry.profile) >= NumProfiles) begin
      onu_ok = 1'b0;
    end
    if (32'(onu_new.entry.report_alloc) >= NUM_ALLOCS) begin
      onu_ok = 1'b0;
    end
    if (onu_read.entry.valid && onu_new.entry.calendar != onu_read.entry.calendar) begin
      onu_ok = 1'b0;
    end
    if (count_read != '0 && onu_new.entry.calendar != onu_read.entry.calendar) begin
      onu_ok = 1'b0;
    end
  end

  always_comb begin
    cal_ok = 1'b1;
    if (32'(cal_new.alloc) >= NUM_ALLOCS) begin
      cal_ok = 1'b0;
    end
    if (32'(cal_new.interval) > MaxInterval) begin
      cal_ok = 1'b0;
    end else if ((cal_new.phase >> cal_new.interval) != '0) begin
      cal_ok = 1'b0;
    end
    if (cal_new.default_size > cal_new.max_size) begin
      cal_ok = 1'b0;
    end
    if (sla_read.valid && sla_read.timing == TimingLowLatency && cal_new.interval != '0) begin
      cal_ok = 1'b0;
    end
  end

  always_comb begin
    unique case (table_q)
      TableSla: rules_ok = sla_ok;
      TableOnu: rules_ok = onu_ok;
      default:  rules_ok = cal_ok;
    endcase
  end

  // Hold the command while a copy of its port runs, then read and check it. A write that
  // changes the region check runs the check on the new entry in place of the old one, and
  // is answered before it is stored. Storing it in the cycle in which its response is
  // valid, or after the copy of a boundary in that cycle, puts the entry in the commit of
  // exactly the boundaries after its response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= TblIdle;
      table_q    <= TableSla;
      port_q     <= '0;
      write_q    <= 1'b0;
      relevant_q <= 1'b0;
      error_q    <= 1'b0;
    end else begin
      unique case (state_q)
        TblIdle: begin
          if (cmd_start_i) begin
            table_q    <= table_e'(sel_table_q);
            port_q     <= PortIdxW'(sel_port_q);
            write_q    <= cmd_write;
            relevant_q <= 1'b0;
            error_q    <= cmd_error;
            state_q    <= cmd_error ? TblDone : TblHold;
          end
        end
        TblHold: begin
          if (!port_hold) begin
            relevant_q <= write_q & ((table_q == TableCal) | cal_any_valid_i[port_q]);
            state_q    <= TblRead;
          end
        end
        TblRead: begin
          state_q <= TblData;
        end
        TblData: begin
          if (!write_q) begin
            state_q <= TblDone;
          end else if (!rules_ok) begin
            error_q <= 1'b1;
            state_q <= TblDone;
          end else begin
            state_q <= relevant_q ? TblWaitCheck : TblDone;
          end
        end
        TblWaitCheck: begin
          if (check_current_i[port_q]) begin
            state_q <= TblDone;
          end
        end
        TblDone: begin
          state_q <= (write_q && !error_q) ? TblWrite : TblIdle;
        end
        TblWrite: begin
          if (!port_hold) begin
            state_q <= (table_q == TableSla && count_inc && count_dec) ? TblCount : TblIdle;
          end
        end
        TblCount: begin
          state_q <= TblIdle;
        end
        default: state_q <= TblIdle;
      endcase
    end
  end

  assign cmd_done_o  = (state_q == TblDone);
  assign cmd_error_o = error_q;

  // Load the entry of a read command into the data registers
  always_comb begin
    data_load       = 1'b0;
    data_load_value = '0;
    if (state_q == TblData && !write_q) begin
      data_load = 1'b1;
      unique case (table_q)
        TableSla: data_load_value = sla_to_words(sla_read);
        TableOnu: data_load_value = onu_to_words(onu_read);
        default:  data_load_value = cal_to_words(cal_read);
      endcase
    end
  end

  // Drive the shadow tables of the selected port
  logic sla_access;
  logic onu_access;
  logic cal_access;

  always_comb begin
    sla_access  = 1'b0;
    onu_access  = 1'b0;
    cal_access  = 1'b0;
    sla_write_o = 1'b0;
    onu_write_o = 1'b0;
    sla_addr_o  = SlaAddrW'(sel_index_q);
    onu_addr_o  = OnuAddrW'(sel_index_q);
    if (state_q == TblRead) begin
      unique case (table_q)
        TableSla: begin
          sla_access = 1'b1;
          if (write_q) begin
            onu_access = 1'b1;
            onu_addr_o = OnuAddrW'(sla_new.onu);
          end
        end
        TableOnu: onu_access = 1'b1;
        default: begin
          sla_access = 1'b1;
          sla_addr_o = SlaAddrW'(cal_new.alloc);
        end
      endcase
    end else if (store) begin
      unique case (table_q)
        TableSla: begin
          sla_access  = 1'b1;
          sla_write_o = 1'b1;
        end
        TableOnu: begin
          onu_access  = 1'b1;
          onu_write_o = 1'b1;
        end
        default: cal_access = 1'b1;
      endcase
    end
  end

  // Read and write the counts
  logic count_access;

  always_comb begin
    count_access  = 1'b0;
    count_write_o = 1'b0;
    count_addr_o  = OnuAddrW'(sla_new.onu);
    count_wdata_o = count_new_q + 1'b1;
    if (state_q == TblRead && write_q) begin
      count_access = (table_q == TableSla) || (table_q == TableOnu);
      if (table_q == TableOnu) begin
        count_addr_o = OnuAddrW'(sel_index_q);
      end
    end else if (sla_checked) begin
      count_access = 1'b1;
      count_addr_o = OnuAddrW'(sla_read.onu);
    end else if (store && table_q == TableSla) begin
      count_access  = count_inc | count_dec;
      count_write_o = 1'b1;
      if (count_dec) begin
        count_addr_o  = OnuAddrW'(old_onu_q);
        count_wdata_o = count_read - 1'b1;
      end
    end else if (state_q == TblCount) begin
      count_access  = 1'b1;
      count_write_o = 1'b1;
    end
  end

  assign sla_wdata_o = sla_new;
  assign onu_wdata_o = onu_new;
  assign cal_wdata_o = cal_new;
  assign cal_index_o = cal_idx_t'(sel_index_q);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic on_port;

    assign on_port = (32'(port_q) == p);
    assign sla_req_o[p] = sla_access & on_port;
    assign onu_req_o[p] = onu_access & on_port;
    assign cal_write_o[p] = cal_access & on_port;
    assign count_req_o[p] = count_access & on_port;
    assign lock_o[p] = on_port & (state_q == TblRead || state_q == TblData || store);
    assign check_dirty_o[p] = on_port & relevant_q & write_q & rules_ok & (state_q == TblData);
    assign check_relevant_o[p] = on_port & relevant_q & ~error_q &
                                 (state_q == TblDone ||
                                  state_q == TblWrite || state_q == TblWaitCheck);
    assign over_o[p] = check_relevant_o[p];
    assign over_cal_valid_o[p] = over_o[p] & (table_q == TableCal) & cal_new.valid;
  end

  assign busy_o       = (state_q != TblIdle);
  assign over_table_o = table_q;
  assign over_index_o = sel_index_q;

  // Command checks
  `GD_ASSERT(a_start_when_idle, cmd_start_i |-> (state_q == TblIdle), clk_i, rst_ni)
  `GD_ASSERT(a_store_once_answered, store |-> $past(state_q == TblDone || state_q == TblWrite),
             clk_i, rst_ni)
  `GD_ASSERT(a_no_reg_write_in_cmd, (state_q != TblIdle) |-> !(sel_write_i || data_write_i != '0),
             clk_i, rst_ni)
  `GD_ASSERT(a_no_access_in_hold,
             (sla_req_o != '0 || onu_req_o != '0 || cal_write_o != '0) |-> (lock_o != '0), clk_i,
             rst_ni)
  `GD_ASSERT(a_port_in_range, (state_q != TblIdle && !error_q) |-> (32'(port_q) < NUM_PORTS),
             clk_i, rst_ni)
  `GD_ASSERT_ONEHOT0(a_one_port_locked, lock_o, clk_i, rst_ni)

  // Count checks. The old entry of an SLA write is a shadow entry that the next commit of its
  // port copies or has copied, so it follows the calendar rule of its ONU.
  logic count_land_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_land_q <= 1'b0;
    end else begin
      count_land_q <= sla_checked;
    end
  end

  `GD_ASSERT(
    a_count_no_overflow,
    store && (table_q == TableSla) && count_inc && !count_dec |-> (32'(count_new_q) < NUM_ALLOCS),
    clk_i, rst_ni)
  `GD_ASSERT(a_count_no_underflow,
             store && (table_q == TableSla) && count_dec |-> (count_read != '0), clk_i, rst_ni)
  `GD_ASSERT(a_count_second_no_overflow, (state_q == TblCount) |-> (32'(count_new_q) < NUM_ALLOCS),
             clk_i, rst_ni)
  `GD_ASSERT(a_count_holds_old_entry, count_land_q && old_valid_q |-> (count_read != '0), clk_i,
             rst_ni)
  `GD_ASSERT(a_count_holds_new_onu, sla_checked && same_onu |-> (count_read != '0), clk_i, rst_ni)
  `GD_ASSERT(
    a_old_entry_calendar_rule,
    sla_checked && same_onu |-> ((sla_read.timing == TimingDynamic) != onu_read.entry.calendar),
    clk_i, rst_ni)
  `GD_ASSERT(a_count_only_in_write, count_req_o != '0 |-> write_q, clk_i, rst_ni)

endmodule
