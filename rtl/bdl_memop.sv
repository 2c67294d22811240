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
    localparam int unsigned ParamW = 7,
    localparam int unsigned WindowW = 6
) (
    /* verilator lint_off SYNCASYNCNET */  // disable iff samples the reset
    input  logic                               clk_i,
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               clear_i,
    input  curve_e                             curve_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the port alternates on phase bit 0
    input  phase_t                             phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               req_i,
    input  logic                               write_i,
    input  amode_e                             amode_i,
    input  logic         [    ParamW-1:0]      param_i,
    input  logic         [ MAX_BASES-1:0][2:0] slots_i,
    input  logic         [ScalarIdxW-1:0]      base_i,
    input  base_idx_t                          record_i,
    input  logic         [   WindowW-1:0]      window_i,
    input  logic         [  CombIdxW-1:0]      comb_idx_i,
    input  logic         [    DigitW-1:0]      digit_i,
    input  row_t                               tb_row_i,
    input  logic                               tb_quad_i,
    input  fe_t                                wdata_i,
    input  logic                               eb_cur_i,
    output bdl_ram_req_t                       ram_req_o,
    input  bdl_ram_rsp_t                       ram_rsp_i,
    output logic                               eb_we_o,
    output logic                               eb_half_o,
    output logic         [ CoordIdxW-1:0]      eb_coord_o,
    output fe_t                                eb_data_o,
    output logic                               ram_busy_o,
    output logic                               eb_busy_o,
    output logic                               fault_o
);

  // --------------------------------------------------------------------------
  // Types and widths
  // --------------------------------------------------------------------------
  localparam int unsigned RowsW = $clog2(EB_COORDS + 1);
  localparam int unsigned BoothW = 5;
  localparam row_t ScratchBase = scratch_row(Cfg, CtxId);
  localparam row_t BatchBase = batch_row(Cfg);
  localparam row_t IdentRow = ScratchBase + row_t'(BATCH_IDENT);

  // Steps of an AM_BDIG read before its entry rows
  typedef enum logic [1:0] {
    BDIG_NONE   = 2'd0,
    BDIG_SCALAR = 2'd1,
    BDIG_WAIT   = 2'd2
  } bdig_e;

  // One read in flight. The scalar row of AM_BDIG goes to the digit
  // register instead of the entry buffer.
  typedef struct packed {
    logic                 valid;
    logic                 scalar;
    logic                 half;
    logic [CoordIdxW-1:0] coord;
    logic                 zero_next;
    logic                 neg;
    logic                 empty;
  } flight_t;

  // --------------------------------------------------------------------------
  // Address at issue
  // --------------------------------------------------------------------------
  row_t             issue_row;
  logic [RowsW-1:0] issue_rows;
  row_t             comb_index;
  row_t             record_row;
  logic [      4:0] record_offset;

  assign comb_index = row_t'({param_i[1:0], comb_idx_i});

  // Batch record row, 26 b = 16 b + 8 b + 2 b
  assign record_offset = (amode_i == AM_BDIG) ? 5'(BATCH_SCALAR) : param_i[4:0];
  assign record_row    = BatchBase + row_t'({record_i, 4'b0000}) + row_t'({record_i, 3'b000}) +
      row_t'({record_i, 1'b0}) + row_t'(record_offset);

  always_comb begin
    issue_row  = '0;
    issue_rows = RowsW'(EB_COORDS);
    unique case (amode_i)
      AM_COMB: begin
        issue_row  = slot_row(slots_i[base_i]) + (comb_index << 1) + comb_index;
        issue_rows = RowsW'(ENTRY_ROWS);
      end
      AM_SCR:  issue_row = ScratchBase + row_t'(param_i[6:0]);
      AM_SDIG: begin
        issue_row = ScratchBase + row_t'(param_i[6:0]) + row_t'({digit_i, 2'b00});
      end
      AM_TB: begin
        issue_row  = tb_row_i;
        issue_rows = tb_quad_i ? RowsW'(EB_COORDS) : RowsW'(ENTRY_ROWS);
      end
      AM_BAT: begin
        issue_row  = record_row;
        issue_rows = RowsW'(param_i[6:5]) + RowsW'(1);
      end
      AM_BDIG: begin
        issue_row  = record_row;
        issue_rows = RowsW'(1 + ENTRY_ROWS);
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
  // every source at once. Every latch returns to zero once the last row is
  // out, to avoid leaving a secret index or value behind.
  //
  // AM_BDIG sends its scalar row, then holds for one port cycle while the
  // row comes back. The window bits are registered on arrival and the entry
  // row is formed from them in the following (foreign) cycle, so the digit
  // never sits on a path from the RAM to the address.
  logic own_cycle;
  logic [RowsW-1:0] left_q;
  row_t row_q;
  logic [CoordIdxW-1:0] coord_q;
  logic write_q;
  logic half_q;
  logic zero_q;
  fe_t data_q;
  logic cleanup_q;
  bdig_e bdig_q;
  logic [WindowW-1:0] window_q;
  logic [BoothW-1:0] booth_q;
  logic booth_load_q;
  logic empty_q;
  logic job_go;
  logic cleanup_go;
  logic last_row;

  assign own_cycle  = (phase_i[0] == CtxId);
  assign job_go     = own_cycle && (left_q != '0) && (bdig_q != BDIG_WAIT);
  assign cleanup_go = own_cycle && cleanup_q && (left_q == '0);
  assign last_row   = job_go && (left_q == RowsW'(1));

  // Booth digit of the registered window bits, magnitude 0 to 8
  logic [3:0] booth_sum;
  logic [3:0] booth_abs;
  logic booth_neg;
  logic booth_zero;
  logic affine;
  logic [3:0] entry_index;
  row_t entry_row;

  assign booth_sum = 4'({booth_q[3], 2'b00}) + 4'({booth_q[2], 1'b0}) + 4'(booth_q[1]) +
      4'(booth_q[0]);
  assign booth_abs = booth_q[4] ? 4'd8 - booth_sum : booth_sum;
  assign booth_neg = booth_q[4] && (booth_sum != 4'd8);

  // Pallas entries are affine and the identity has no affine form, so a zero
  // digit reads entry 1 there and marks the lookup empty in coordinate 3.
  assign booth_zero = (booth_q == '0) || (booth_q == '1);
  assign affine = (curve_i == CURVE_PALLAS);
  assign entry_index = booth_abs | {3'b000, booth_zero && affine};

  // Entry |d| starts 3 |d| - 2 rows after the scalar row
  assign entry_row = (booth_zero && !affine) ? IdentRow :
      row_q + row_t'({entry_index, 1'b0}) + row_t'(entry_index) - row_t'(2);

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
      bdig_q    <= BDIG_NONE;
      window_q  <= '0;
      empty_q   <= 1'b0;
    end else if (clear_i) begin
      left_q    <= '0;
      row_q     <= '0;
      coord_q   <= '0;
      write_q   <= 1'b0;
      half_q    <= 1'b0;
      zero_q    <= 1'b0;
      data_q    <= '0;
      cleanup_q <= 1'b1;
      bdig_q    <= BDIG_NONE;
      window_q  <= '0;
      empty_q   <= 1'b0;
    end else if (req_i) begin
      left_q   <= issue_rows;
      row_q    <= issue_row;
      coord_q  <= '0;
      write_q  <= write_i;
      half_q   <= ~eb_cur_i;
      zero_q   <= !write_i && (amode_i inside {AM_COMB, AM_BDIG});
      data_q   <= write_i ? wdata_i : '0;
      bdig_q   <= (!write_i && amode_i == AM_BDIG) ? BDIG_SCALAR : BDIG_NONE;
      window_q <= (!write_i && amode_i == AM_BDIG) ? window_i : '0;
      empty_q  <= 1'b0;
    end else if (booth_load_q) begin
      row_q   <= entry_row;
      bdig_q  <= BDIG_NONE;
      empty_q <= booth_zero && affine;
    end else if (last_row) begin
      left_q   <= '0;
      row_q    <= '0;
      coord_q  <= '0;
      write_q  <= 1'b0;
      half_q   <= 1'b0;
      zero_q   <= 1'b0;
      data_q   <= '0;
      window_q <= '0;
      empty_q  <= 1'b0;
    end else if (job_go && bdig_q == BDIG_SCALAR) begin
      left_q <= left_q - RowsW'(1);
      bdig_q <= BDIG_WAIT;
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
  logic zero_neg_q;
  logic zero_empty_q;

  always_comb begin
    flight_d = '0;
    if (job_go && !write_q) begin
      flight_d.valid     = 1'b1;
      flight_d.scalar    = (bdig_q == BDIG_SCALAR);
      flight_d.half      = half_q;
      flight_d.coord     = coord_q;
      flight_d.zero_next = zero_q && (left_q == RowsW'(1));
      flight_d.neg       = zero_q && (left_q == RowsW'(1)) && booth_neg;
      flight_d.empty     = zero_q && (left_q == RowsW'(1)) && empty_q;
    end
  end

  assign arrive = flight_q[RAM_RD_LAT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q     <= '0;
      zero_wr_q    <= 1'b0;
      zero_half_q  <= 1'b0;
      zero_neg_q   <= 1'b0;
      zero_empty_q <= 1'b0;
    end else if (clear_i) begin
      flight_q     <= '0;
      zero_wr_q    <= 1'b0;
      zero_half_q  <= 1'b0;
      zero_neg_q   <= 1'b0;
      zero_empty_q <= 1'b0;
    end else begin
      flight_q     <= {flight_q[RAM_RD_LAT-2:0], flight_d};
      zero_wr_q    <= arrive.valid && arrive.zero_next;
      zero_half_q  <= arrive.valid && arrive.half;
      zero_neg_q   <= arrive.valid && arrive.neg;
      zero_empty_q <= arrive.valid && arrive.empty;
    end
  end

  // --------------------------------------------------------------------------
  // Booth window of the scalar row
  // --------------------------------------------------------------------------
  // Bits s[4w+3:4w-1] with s[-1] = 0, kept until the last entry row is out
  logic [FE_W:0] scalar_bits;
  logic booth_take;

  assign scalar_bits = {ram_rsp_i.rdata, 1'b0};
  assign booth_take  = arrive.valid && arrive.scalar;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booth_q      <= '0;
      booth_load_q <= 1'b0;
    end else if (clear_i || last_row) begin
      booth_q      <= '0;
      booth_load_q <= 1'b0;
    end else begin
      booth_load_q <= booth_take;
      if (booth_take) begin
        booth_q <= scalar_bits[{1'b0, window_q, 2'b00}+:BoothW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry-buffer write
  // --------------------------------------------------------------------------
  // Rows arrive only in cycles of one parity, so the write of coordinate 3
  // in the cycle after the last row never meets a row write. It is zero for
  // AM_COMB, and for AM_BDIG it holds the digit's sign in bit 0 and the empty
  // mark of a zero digit on Pallas in bit 1.
  always_comb begin
    eb_we_o    = 1'b0;
    eb_half_o  = 1'b0;
    eb_coord_o = '0;
    eb_data_o  = '0;
    if (arrive.valid && !arrive.scalar) begin
      eb_we_o    = 1'b1;
      eb_half_o  = arrive.half;
      eb_coord_o = arrive.coord;
      eb_data_o  = ram_rsp_i.rdata;
    end else if (zero_wr_q) begin
      eb_we_o    = 1'b1;
      eb_half_o  = zero_half_q;
      eb_coord_o = CoordIdxW'(EB_COORDS - 1);
      eb_data_o  = fe_t'({zero_empty_q, zero_neg_q});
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
      req_i && write_i |-> amode_i inside {AM_SCR, AM_TB, AM_BAT})
  else $error("M_WR with a read-only address mode");

  a_mode_defined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i |-> amode_i inside {AM_COMB, AM_SCR, AM_SDIG, AM_TB, AM_BAT, AM_BDIG})
  else $error("undefined address mode");

  a_batch_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && amode_i inside {AM_BAT, AM_BDIG} |-> 32'(record_i) < BATCH_MAX)
  else $error("batch base beyond the batch area");

  a_batch_offset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && amode_i == AM_BAT |->
      32'(param_i[4:0]) + (write_i ? 0 : 32'(param_i[6:5])) < BATCH_REC_ROWS)
  else $error("batch rows beyond the record");

  a_batch_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i && amode_i inside {AM_BAT, AM_BDIG} |->
      issue_row >= BatchBase && 32'(issue_row) < 32'(BatchBase) + BATCH_ROWS)
  else $error("batch row outside the batch area");

  a_entry_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      booth_load_q |-> !own_cycle && left_q == RowsW'(ENTRY_ROWS) && ((booth_zero && !affine) ||
      (entry_row >= BatchBase && 32'(entry_row) + ENTRY_ROWS <= 32'(BatchBase) + BATCH_ROWS)))
  else $error("Booth entry row out of step or outside the batch area");

  a_booth_magnitude :
  assert property (@(posedge clk_i) disable iff (!rst_ni) booth_abs <= 4'd8)
  else $error("Booth digit magnitude above 8");

  a_booth_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) booth_zero == (booth_abs == '0))
  else $error("zero Booth digit decoded apart from its magnitude");

  a_empty_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      booth_load_q && booth_zero && affine |-> entry_row == row_q + row_t'(1))
  else $error("zero digit on Pallas does not read entry 1");

  a_empty_mark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      empty_q |-> affine && booth_zero && left_q != '0 && !write_q && bdig_q == BDIG_NONE)
  else $error("empty mark outside a Pallas zero digit");

  a_bdig_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bdig_q == BDIG_WAIT |-> left_q == RowsW'(ENTRY_ROWS) && !write_q)
  else $error("digit wait outside an AM_BDIG read");

  a_last_row_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_row && !req_i && !clear_i |=> row_q == '0 && data_q == '0 && window_q == '0 &&
      booth_q == '0 && bdig_q == BDIG_NONE && !empty_q)
  else $error("memory-op latches hold data after the last row");

  a_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_req_o.valid |-> 32'(ram_req_o.row) < ram_rows(
      Cfg
  ))
  else $error("RAM row out of range");

  a_zeroized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> (row_q == '0) && (data_q == '0) && (left_q == '0) && (flight_q == '0) &&
      !zero_wr_q && !zero_neg_q && !zero_empty_q && !eb_we_o && (booth_q == '0) && (window_q == '0) &&
      !booth_load_q && (bdig_q == BDIG_NONE) && !empty_q)
  else $error("memory-op latches hold data after clear");

  a_cleanup_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      clear_i
  ) |-> ##[0:1] ram_req_o.valid && !ram_req_o.we && ram_req_o.row == ScratchBase)
  else $error("no clean-up read after clear");
`endif

endmodule
