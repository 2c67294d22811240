// ============================================================================
// bdl_memop.sv : table-RAM access and entry-buffer loader
// ============================================================================

module bdl_memop
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg = bdl_pkg::BDL_CFG_DEFAULT,
    parameter logic CtxId = 1'b0,
    localparam int unsigned ScalarIdxW = $clog2(MAX_BASES),
    localparam int unsigned CombIdxW = 5,
    localparam int unsigned DigitW = 4,
    localparam int unsigned CoordIdxW = $clog2(EB_COORDS),
    localparam int unsigned ScratchOffW = 7
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                                clk_i,
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                clear_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the port alternates on phase bit 0
    input  phase_t                              phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                req_i,
    input  logic                                write_i,
    input  amode_e                              amode_i,
    input  logic         [ScratchOffW-1:0]      param_i,
    input  logic         [  MAX_BASES-1:0][2:0] slots_i,
    input  logic         [ ScalarIdxW-1:0]      base_i,
    input  logic         [   CombIdxW-1:0]      comb_idx_i,
    input  logic         [     DigitW-1:0]      digit_i,
    input  row_t                                tb_row_i,
    input  logic                                tb_quad_i,
    input  fe_t                                 wdata_i,
    input  logic                                eb_cur_i,
    output bdl_ram_req_t                        ram_req_o,
    input  bdl_ram_rsp_t                        ram_rsp_i,
    output logic                                eb_we_o,
    output logic                                eb_half_o,
    output logic         [  CoordIdxW-1:0]      eb_coord_o,
    output fe_t                                 eb_data_o,
    output logic                                ram_busy_o,
    output logic                                eb_busy_o,
    output logic                                fault_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned RowsW = $clog2(EB_COORDS + 1);
  localparam row_t ScratchBase = scratch_row(Cfg, CtxId);

  // One read in flight towards the entry buffer
  typedef struct packed {
    logic                 valid;
    logic                 half;
    logic [CoordIdxW-1:0] coord;
    logic                 zero_next;
  } flight_t;

  // --------------------------------------------------------------------------
  // Address at issue
  // --------------------------------------------------------------------------
  row_t             issue_row;
  logic [RowsW-1:0] issue_rows;
  row_t             comb_index;

  assign comb_index = row_t'({param_i[1:0], comb_idx_i});

  always_comb begin
    issue_row  = '0;
    issue_rows = RowsW'(EB_COORDS);
    unique case (amode_i)
      AM_COMB: begin
        issue_row  = slot_row(slots_i[base_i]) + (comb_index << 1) + comb_index;
        issue_rows = RowsW'(ENTRY_ROWS);
      end
      AM_SCR:  issue_row = ScratchBase + row_t'(param_i);
      AM_SDIG: begin
        issue_row = ScratchBase + row_t'(param_i) + row_t'({digit_i, 2'b00});
      end
      AM_TB: begin
        issue_row  = tb_row_i;
        issue_rows = tb_quad_i ? RowsW'(EB_COORDS) : RowsW'(ENTRY_ROWS);
      end
      default: ;
    endcase
    if (write_i) begin
      issue_rows = RowsW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Access latches
  // --------------------------------------------------------------------------
  // Row, data and count are latched at issue, so the next word may change
  // every source at once. Both latches return to zero once the last row is
  // out, to avoid leaving a secret index or value behind.
  logic own_cycle;
  logic [RowsW-1:0] left_q;
  row_t row_q;
  logic [CoordIdxW-1:0] coord_q;
  logic write_q;
  logic half_q;
  logic zero_q;
  fe_t data_q;
  logic cleanup_q;
  logic job_go;
  logic cleanup_go;
  logic last_row;

  assign own_cycle  = (phase_i[0] == CtxId);
  assign job_go     = own_cycle && (left_q != '0);
  assign cleanup_go = own_cycle && cleanup_q && (left_q == '0);
  assign last_row   = job_go && (left_q == RowsW'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q    <= '0;
      row_q     <= '0;
      coord_q   <= '0;
      write_q   <= 1'b0;
      half_q    <= 1'b0;
      zero_q    <= 1'b0;
      data_q    <= '0;
      cleanup_q <= 1'b0;
    end else if (clear_i) begin
      left_q    <= '0;
      row_q     <= '0;
      coord_q   <= '0;
      write_q   <= 1'b0;
      half_q    <= 1'b0;
      zero_q    <= 1'b0;
      data_q    <= '0;
      cleanup_q <= 1'b1;
    end else if (req_i) begin
      left_q  <= issue_rows;
      row_q   <= issue_row;
      coord_q <= '0;
      write_q <= write_i;
      half_q  <= ~eb_cur_i;
      zero_q  <= !write_i && (amode_i == AM_COMB);
      data_q  <= write_i ? wdata_i : '0;
    end else if (last_row) begin
      left_q  <= '0;
      row_q   <= '0;
      coord_q <= '0;
      write_q <= 1'b0;
      half_q  <= 1'b0;
      zero_q  <= 1'b0;
      data_q  <= '0;
    end else if (job_go) begin
      left_q  <= left_q - RowsW'(1);
      row_q   <= row_q + row_t'(1);
      coord_q <= coord_q + CoordIdxW'(1);
    end else if (cleanup_go) begin
      cleanup_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // RAM request
  // --------------------------------------------------------------------------
  // The clean-up read has no flight entry, so its data and parity are dropped.
  always_comb begin
    ram_req_o = '0;
    if (job_go) begin
      ram_req_o.valid = 1'b1;
      ram_req_o.we    = write_q;
      ram_req_o.row   = row_q;
      ram_req_o.wdata = data_q;
    end else if (cleanup_go) begin
      ram_req_o.valid = 1'b1;
      ram_req_o.row   = ScratchBase;
    end
  end

  // --------------------------------------------------------------------------
  // Reads in flight
  // --------------------------------------------------------------------------
  flight_t flight_d;
  flight_t [RAM_RD_LAT-1:0] flight_q;
  flight_t arrive;
  logic zero_wr_q;
  logic zero_half_q;

  always_comb begin
    flight_d = '0;
    if (job_go && !write_q) begin
      flight_d.valid     = 1'b1;
      flight_d.half      = half_q;
      flight_d.coord     = coord_q;
      flight_d.zero_next = zero_q && (left_q == RowsW'(1));
    end
  end

  assign arrive = flight_q[RAM_RD_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q    <= '0;
      zero_wr_q   <= 1'b0;
      zero_half_q <= 1'b0;
    end else if (clear_i) begin
      flight_q    <= '0;
      zero_wr_q   <= 1'b0;
      zero_half_q <= 1'b0;
    end else begin
      flight_q    <= {flight_q[RAM_RD_LAT-2:0], flight_d};
      zero_wr_q   <= arrive.valid && arrive.zero_next;
      zero_half_q <= arrive.valid && arrive.half;
    end
  end

  // --------------------------------------------------------------------------
  // Entry-buffer write
  // --------------------------------------------------------------------------
  // Rows arrive only in cycles of one parity, so the zero write of
  // coordinate 3 in the cycle after the last row never meets a row write.
  always_comb begin
    eb_we_o    = 1'b0;
    eb_half_o  = 1'b0;
    eb_coord_o = '0;
    eb_data_o  = '0;
    if (arrive.valid) begin
      eb_we_o    = 1'b1;
      eb_half_o  = arrive.half;
      eb_coord_o = arrive.coord;
      eb_data_o  = ram_rsp_i.rdata;
    end else if (zero_wr_q) begin
      eb_we_o    = 1'b1;
      eb_half_o  = zero_half_q;
      eb_coord_o = CoordIdxW'(EB_COORDS - 1);
    end
  end

  // --------------------------------------------------------------------------
  // Busy flags and parity fault
  // --------------------------------------------------------------------------
  // The unit takes a new access in the cycle its last row goes out.
  logic [1:0] half_loading;

  always_comb begin
    half_loading = '0;
    if (left_q != '0 && !write_q) begin
      half_loading[half_q] = 1'b1;
    end
    for (int unsigned i = 0; i < RAM_RD_LAT; i++) begin
      if (flight_q[i].valid) begin
        half_loading[flight_q[i].half] = 1'b1;
      end
    end
    if (zero_wr_q) begin
      half_loading[zero_half_q] = 1'b1;
    end
  end

  assign ram_busy_o = cleanup_q || (left_q > RowsW'(1)) || (left_q == RowsW'(1) && !own_cycle);
  assign eb_busy_o  = half_loading[eb_cur_i];

  logic fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= !clear_i && arrive.valid && ram_rsp_i.perr;
    end
  end

  assign fault_o = fault_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_own_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_o.valid |-> own_cycle)
  else $error("RAM request outside the context's port cycle");

  a_req_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !ram_busy_o && !clear_i)
  else $error("memory op issued while the unit is busy");

  a_rsp_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive.valid |-> ram_rsp_i.valid)
  else $error("entry-buffer row expected but no RAM response");

  a_eb_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(arrive.valid && zero_wr_q))
  else $error("row write and zero write in one cycle");

  a_read_only_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && write_i |-> amode_i inside {AM_SCR, AM_TB})
  else $error("M_WR with a read-only address mode");

  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_o.valid |-> 32'(ram_req_o.row) < ram_rows(
      Cfg
  ))
  else $error("RAM row out of range");

  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (row_q == '0) && (data_q == '0) && (left_q == '0) && (flight_q == '0) &&
      !zero_wr_q && !eb_we_o)
  else $error("memory-op latches hold data after clear");

  a_cleanup_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      clear_i
  ) |-> ##[0:1] ram_req_o.valid && !ram_req_o.we && ram_req_o.row == ScratchBase)
  else $error("no clean-up read after clear");
`endif

endmodule
