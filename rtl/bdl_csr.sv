// ============================================================================
// bdl_csr.sv : AXI4-Lite register block
// ============================================================================

module bdl_csr
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t Cfg        = bdl_pkg::BDL_CFG_DEFAULT,
    parameter type      axil_req_t = bdl_axil_req_t,
    parameter type      axil_rsp_t = bdl_axil_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  axil_req_t                     axil_req_i,
    output axil_rsp_t                     axil_rsp_o,
    output bdl_ring_cfg_t [  NUM_CTX-1:0] ring_cfg_o,
    input  bdl_ring_sts_t [  NUM_CTX-1:0] ring_sts_i,
    output bdl_key_wr_t                   key_wr_o,
    output logic          [ NUM_KEYS-1:0] key_clear_o,
    input  logic          [ NUM_KEYS-1:0] key_valid_i,
    input  slot_info_t    [MAX_SLOTS-1:0] slot_info_i,
    input  logic                          alarm_i,
    input  logic          [  FAULT_W-1:0] alarm_cause_i,
    output logic                          alarm_clear_o,
    output logic                          irq_done_o,
    output logic                          irq_error_o,
    output logic                          fault_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned CtxShift = $clog2(REG_CTX_STRIDE);
  localparam int unsigned KeyShift = $clog2(REG_KEY_STRIDE);
  localparam int unsigned CtxSpan = NUM_CTX * REG_CTX_STRIDE;
  localparam int unsigned KeySpan = NUM_KEYS * REG_KEY_STRIDE;
  localparam int unsigned IrqW = 5;
  localparam int unsigned RingAlign = 6;
  localparam logic [3:0] MaxRingLog2 = 4'd12;
  localparam logic [31:0] LoMask = ~32'((1 << RingAlign) - 1);
  localparam logic [31:0] ConfigValue = {16'h0, 8'(NUM_KEYS), 4'(NUM_CTX), Cfg.num_slots};
  localparam int unsigned WriteStateW = 4;

  // Write channel: address held, data held and response pending. Even-weight
  // codes, so any single flipped bit lands on an illegal state.
  typedef enum logic [WriteStateW-1:0] {
    WR_IDLE      = 4'b0000,
    WR_ADDR      = 4'b0011,
    WR_DATA      = 4'b0101,
    WR_FULL      = 4'b0110,
    WR_RESP      = 4'b1001,
    WR_RESP_ADDR = 4'b1010,
    WR_RESP_DATA = 4'b1100,
    WR_RESP_FULL = 4'b1111
  } write_state_e;

  typedef logic [WriteStateW-1:0] write_code_t;

  typedef enum logic [4:0] {
    R_NONE,
    R_ID,
    R_VERSION,
    R_CONFIG,
    R_IRQ_STATUS,
    R_IRQ_ENABLE,
    R_ALARM,
    R_SLOT_STATE,
    R_KEY_VALID,
    R_KEY_CLEAR,
    R_SLOT_CURVE,
    R_RING_LO,
    R_RING_HI,
    R_RING_SIZE,
    R_PROD,
    R_CONS,
    R_CTRL,
    R_STATUS,
    R_CYCLES,
    R_KEY
  } reg_e;

  typedef struct packed {
    reg_e sel;
    logic ctx;
  } reg_hit_t;

  function automatic reg_hit_t decode(input logic [11:2] addr);
    logic [11:0] word_addr;
    logic [11:0] ctx_offset;
    reg_hit_t    hit;

    word_addr  = {addr, 2'b00};
    ctx_offset = word_addr & 12'(REG_CTX_STRIDE - 1);
    hit.sel    = R_NONE;
    hit.ctx    = word_addr[CtxShift];

    if (word_addr >= REG_KEY_BASE && 32'(word_addr) < 32'(REG_KEY_BASE) + KeySpan) begin
      hit.sel = R_KEY;
    end else if (word_addr >= REG_CTX_BASE && 32'(word_addr) < 32'(REG_CTX_BASE) + CtxSpan) begin
      unique case (ctx_offset)
        CTX_RING_LO:   hit.sel = R_RING_LO;
        CTX_RING_HI:   hit.sel = R_RING_HI;
        CTX_RING_SIZE: hit.sel = R_RING_SIZE;
        CTX_PROD:      hit.sel = R_PROD;
        CTX_CONS:      hit.sel = R_CONS;
        CTX_CTRL:      hit.sel = R_CTRL;
        CTX_STATUS:    hit.sel = R_STATUS;
        CTX_CYCLES:    hit.sel = R_CYCLES;
        default:       hit.sel = R_NONE;
      endcase
    end else begin
      unique case (word_addr)
        REG_ID:         hit.sel = R_ID;
        REG_VERSION:    hit.sel = R_VERSION;
        REG_CONFIG:     hit.sel = R_CONFIG;
        REG_IRQ_STATUS: hit.sel = R_IRQ_STATUS;
        REG_IRQ_ENABLE: hit.sel = R_IRQ_ENABLE;
        REG_ALARM:      hit.sel = R_ALARM;
        REG_SLOT_STATE: hit.sel = R_SLOT_STATE;
        REG_KEY_VALID:  hit.sel = R_KEY_VALID;
        REG_KEY_CLEAR:  hit.sel = R_KEY_CLEAR;
        REG_SLOT_CURVE: hit.sel = R_SLOT_CURVE;
        default:        hit.sel = R_NONE;
      endcase
    end
    return hit;
  endfunction

  function automatic logic [7:0] pick(input logic [7:0] old, input logic [7:0] data,
                                      input logic strb);
    return strb ? data : old;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int unsigned byte_idx = 0; byte_idx < 4; byte_idx++) begin
      result[8*byte_idx+:8] = pick(old[8*byte_idx+:8], data[8*byte_idx+:8], strb[byte_idx]);
    end
    return result;
  endfunction

  function automatic write_code_t write_state(input logic aw_full, input logic w_full,
                                              input logic b_valid);
    write_state_e state;
    logic [2:0] flags;
    flags = {b_valid, aw_full, w_full};
    unique case (flags)
      3'b000:  state = WR_IDLE;
      3'b010:  state = WR_ADDR;
      3'b001:  state = WR_DATA;
      3'b011:  state = WR_FULL;
      3'b100:  state = WR_RESP;
      3'b110:  state = WR_RESP_ADDR;
      3'b101:  state = WR_RESP_DATA;
      default: state = WR_RESP_FULL;
    endcase
    return state;
  endfunction

  // ==========================================================================
  // Write channel
  // ==========================================================================
  // The state flop is a plain vector so that any code, legal or not, can be
  // held and then detected by the decode below.
  logic               port_ready_q;
  write_code_t        write_state_q;
  logic               aw_full;
  logic        [11:2] aw_addr_q;
  logic               w_full;
  logic        [31:0] w_data_q;
  logic        [ 3:0] w_strb_q;
  logic               b_valid;
  logic        [ 1:0] b_resp_q;
  logic               write_illegal;
  logic               aw_full_d;
  logic               w_full_d;
  logic               b_valid_d;
  logic               fault_q;

  logic               aw_take;
  logic               w_take;
  logic               write_fire;
  reg_hit_t           write_hit;
  logic               write_full_strb;
  logic               write_error;
  logic               write_ok;

  // Plain case so that synthesis keeps the default branch for illegal codes
  always_comb begin
    aw_full       = 1'b0;
    w_full        = 1'b0;
    b_valid       = 1'b0;
    write_illegal = 1'b0;
    case (write_state_q)
      WR_IDLE: begin
      end
      WR_ADDR: begin
        aw_full = 1'b1;
      end
      WR_DATA: begin
        w_full = 1'b1;
      end
      WR_FULL: begin
        aw_full = 1'b1;
        w_full  = 1'b1;
      end
      WR_RESP: begin
        b_valid = 1'b1;
      end
      WR_RESP_ADDR: begin
        b_valid = 1'b1;
        aw_full = 1'b1;
      end
      WR_RESP_DATA: begin
        b_valid = 1'b1;
        w_full  = 1'b1;
      end
      WR_RESP_FULL: begin
        b_valid = 1'b1;
        aw_full = 1'b1;
        w_full  = 1'b1;
      end
      default: begin
        write_illegal = 1'b1;
      end
    endcase
  end

  assign aw_take = axil_req_i.awvalid && port_ready_q && !aw_full;
  assign w_take = axil_req_i.wvalid && port_ready_q && !w_full;
  assign write_fire = aw_full && w_full && !b_valid;
  assign write_hit = decode(aw_addr_q);
  assign write_full_strb = w_strb_q == 4'hF;
  assign write_error     = write_hit.sel == R_NONE ||
                           (write_hit.sel inside {R_KEY, R_CTRL} && !write_full_strb);
  assign write_ok = write_fire && !write_error;

  // Ready stays low until the first clock after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ready_q <= 1'b0;
    end else begin
      port_ready_q <= 1'b1;
    end
  end

  always_comb begin
    aw_full_d = aw_full;
    w_full_d  = w_full;
    b_valid_d = b_valid;
    if (aw_take) begin
      aw_full_d = 1'b1;
    end else if (write_fire) begin
      aw_full_d = 1'b0;
    end
    if (w_take) begin
      w_full_d = 1'b1;
    end else if (write_fire) begin
      w_full_d = 1'b0;
    end
    if (write_fire) begin
      b_valid_d = 1'b1;
    end else if (axil_req_i.bready) begin
      b_valid_d = 1'b0;
    end
  end

  // The write data is cleared once used because key words pass through it.
  // An illegal state drops the write held, so nothing is written and no
  // response is given for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state_q <= WR_IDLE;
      aw_addr_q     <= '0;
      w_data_q      <= '0;
      w_strb_q      <= '0;
      b_resp_q      <= AXI_RESP_OKAY;
      fault_q       <= 1'b0;
    end else begin
      fault_q <= write_illegal;
      write_state_q <= write_state(aw_full_d, w_full_d, b_valid_d);

      if (aw_take) begin
        aw_addr_q <= axil_req_i.awaddr[11:2];
      end

      if (w_take) begin
        w_data_q <= axil_req_i.wdata;
        w_strb_q <= axil_req_i.wstrb;
      end else if (write_fire || write_illegal) begin
        w_data_q <= '0;
        w_strb_q <= '0;
      end

      if (write_fire) begin
        b_resp_q <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (axil_req_i.bready) begin
        b_resp_q <= AXI_RESP_OKAY;
      end
    end
  end

  assign fault_o = fault_q;

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [   IrqW-1:0]       irq_status_q;
  logic [   IrqW-1:0]       irq_enable_q;
  logic                     alarm_seen_q;
  logic [   IrqW-1:0]       irq_set;
  logic [   IrqW-1:0]       irq_clear;

  logic [NUM_CTX-1:0][63:0] ring_base_q;
  logic [NUM_CTX-1:0][ 3:0] ring_log2_q;
  logic [NUM_CTX-1:0][15:0] prod_q;
  logic [NUM_CTX-1:0]       run_q;
  logic [NUM_CTX-1:0]       abort_q;

  // Interrupt status, set wins over clear
  always_comb begin
    irq_set = '0;
    for (int unsigned ctx = 0; ctx < NUM_CTX; ctx++) begin
      irq_set[ctx]   = ring_sts_i[ctx].done_pulse;
      irq_set[2+ctx] = ring_sts_i[ctx].error_pulse;
    end
    irq_set[4] = alarm_i && !alarm_seen_q;
    irq_clear  = (write_ok && write_hit.sel == R_IRQ_STATUS && w_strb_q[0]) ? w_data_q[IrqW-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      alarm_seen_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      alarm_seen_q <= alarm_i;
      if (write_ok && write_hit.sel == R_IRQ_ENABLE && w_strb_q[0]) begin
        irq_enable_q <= w_data_q[IrqW-1:0];
      end
    end
  end

  assign irq_done_o  = |(irq_status_q[1:0] & irq_enable_q[1:0]);
  assign irq_error_o = |(irq_status_q[4:2] & irq_enable_q[4:2]);

  // Ring registers
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ring
    logic        this_ctx;
    logic        locked;
    logic [31:0] base_lo;
    logic [31:0] base_hi;
    logic [15:0] prod_next;
    logic        cons_hit;
    logic [15:0] cons_data;
    logic [ 1:0] cons_bytes;
    logic [ 3:0] size_next;

    assign this_ctx = write_ok && write_hit.ctx == 1'(ctx);
    assign locked = run_q[ctx] || ring_sts_i[ctx].busy;
    assign base_lo = merge(ring_base_q[ctx][31:0], w_data_q, w_strb_q) & LoMask;
    assign base_hi = merge(ring_base_q[ctx][63:32], w_data_q, w_strb_q);
    assign prod_next = {
      pick(prod_q[ctx][15:8], w_data_q[15:8], w_strb_q[1]),
      pick(prod_q[ctx][7:0], w_data_q[7:0], w_strb_q[0])
    };
    assign cons_hit = this_ctx && (write_hit.sel == R_CONS);

    // CONS lives in the ring, which merges the strobed bytes into its own
    // index or refuses the write. Merging here instead would pass the ring
    // status through to ring_cfg_o in one cycle.
    assign cons_data = cons_hit ? w_data_q[15:0] : '0;
    assign cons_bytes = cons_hit ? w_strb_q[1:0] : '0;
    assign size_next = (w_data_q[3:0] > MaxRingLog2) ? MaxRingLog2 : w_data_q[3:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_base_q[ctx] <= '0;
        ring_log2_q[ctx] <= '0;
        prod_q[ctx]      <= '0;
        run_q[ctx]       <= 1'b0;
        abort_q[ctx]     <= 1'b0;
      end else begin
        abort_q[ctx] <= 1'b0;
        if (this_ctx) begin
          unique case (write_hit.sel)
            R_RING_LO: begin
              if (!locked) begin
                ring_base_q[ctx][31:0] <= base_lo;
              end
            end
            R_RING_HI: begin
              if (!locked) begin
                ring_base_q[ctx][63:32] <= base_hi;
              end
            end
            R_RING_SIZE: begin
              if (!locked && w_strb_q[0]) begin
                ring_log2_q[ctx] <= size_next;
              end
            end
            R_PROD: begin
              prod_q[ctx] <= prod_next;
            end
            R_CTRL: begin
              run_q[ctx]   <= w_data_q[0];
              abort_q[ctx] <= w_data_q[1];
            end
            default: ;
          endcase
        end
      end
    end

    assign ring_cfg_o[ctx] = '{
            ring_base: ring_base_q[ctx],
            ring_log2: ring_log2_q[ctx],
            prod_idx: prod_q[ctx],
            run: run_q[ctx],
            abort_req: abort_q[ctx],
            cons_write: cons_hit,
            cons_value: cons_data,
            cons_strb: cons_bytes
        };
  end

  // Write pulses
  assign alarm_clear_o = write_ok && write_hit.sel == R_ALARM && w_strb_q[0] && w_data_q[0];
  assign key_clear_o   = (write_ok && write_hit.sel == R_KEY_CLEAR && w_strb_q[0]) ?
                         w_data_q[NUM_KEYS-1:0] : '0;

  always_comb begin
    key_wr_o = '0;
    if (write_ok && write_hit.sel == R_KEY) begin
      key_wr_o = '{
          valid: 1'b1,
          slot: aw_addr_q[KeyShift+:3],
          word: aw_addr_q[2+:4],
          data: w_data_q
      };
    end
  end

  // ==========================================================================
  // Read channel
  // ==========================================================================
  logic            ar_take;
  reg_hit_t        read_hit;
  logic     [31:0] read_data;
  logic            r_valid_q;
  logic     [31:0] r_data_q;
  logic     [ 1:0] r_resp_q;

  assign ar_take  = axil_req_i.arvalid && port_ready_q && !r_valid_q;
  assign read_hit = decode(axil_req_i.araddr[11:2]);

  always_comb begin
    read_data = '0;
    unique case (read_hit.sel)
      R_ID:         read_data = BDL_ID_VALUE;
      R_VERSION:    read_data = BDL_VERSION_VALUE;
      R_CONFIG:     read_data = ConfigValue;
      R_IRQ_STATUS: read_data = 32'(irq_status_q);
      R_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      R_ALARM:      read_data = 32'({alarm_cause_i, 3'b000, alarm_i});
      R_SLOT_STATE: begin
        for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
          read_data[4*slot+:4] = {
            slot_info_i[slot].owner, slot_info_i[slot].curve[0], slot_info_i[slot].state
          };
        end
      end
      R_SLOT_CURVE: begin
        for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
          read_data[2*slot+:2] = (slot_info_i[slot].state == SLOT_EMPTY) ?
              2'b00 : slot_info_i[slot].curve;
        end
      end
      R_KEY_VALID:  read_data = 32'(key_valid_i);
      R_RING_LO:    read_data = ring_base_q[read_hit.ctx][31:0];
      R_RING_HI:    read_data = ring_base_q[read_hit.ctx][63:32];
      R_RING_SIZE:  read_data = 32'(ring_log2_q[read_hit.ctx]);
      R_PROD:       read_data = 32'(prod_q[read_hit.ctx]);
      R_CONS:       read_data = 32'(ring_sts_i[read_hit.ctx].cons_idx);
      R_CTRL:       read_data = 32'(run_q[read_hit.ctx]);
      R_STATUS: begin
        read_data = {
          ring_sts_i[read_hit.ctx].err_idx,
          ring_sts_i[read_hit.ctx].err_code,
          6'h0,
          ring_sts_i[read_hit.ctx].halted,
          ring_sts_i[read_hit.ctx].busy
        };
      end
      R_CYCLES:     read_data = ring_sts_i[read_hit.ctx].last_cycles;
      default:      read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AXI_RESP_OKAY;
    end else if (ar_take) begin
      r_valid_q <= 1'b1;
      r_data_q  <= read_data;
      r_resp_q  <= (read_hit.sel == R_NONE) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (axil_req_i.rready) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AXI_RESP_OKAY;
    end
  end

  always_comb begin
    axil_rsp_o         = '0;
    axil_rsp_o.awready = port_ready_q && !aw_full;
    axil_rsp_o.wready  = port_ready_q && !w_full;
    axil_rsp_o.bvalid  = b_valid;
    axil_rsp_o.bresp   = b_resp_q;
    axil_rsp_o.arready = port_ready_q && !r_valid_q;
    axil_rsp_o.rvalid  = r_valid_q;
    axil_rsp_o.rdata   = r_data_q;
    axil_rsp_o.rresp   = r_resp_q;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Protection bits and address bits above the 4 KiB window are not decoded
  logic unused_req;
  assign unused_req = ^{axil_req_i.awprot, axil_req_i.arprot, axil_req_i.awaddr[31:12],
                        axil_req_i.araddr[31:12]};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  a_b_held :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    b_valid && !axil_req_i.bready |=> write_illegal || b_valid && $stable(
      b_resp_q
  ));

  a_r_held :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    r_valid_q && !axil_req_i.rready |=> r_valid_q && $stable(
      r_data_q
  ) && $stable(
      r_resp_q
  ));

  a_no_ready_at_reset_exit :
  assert property (@(posedge clk_i) $rose(
      rst_ni
  ) |-> !axil_rsp_o.awready && !axil_rsp_o.wready && !axil_rsp_o.arready);

  a_one_write_per_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_fire |=> b_valid && !write_fire);

  a_w_cleared_after_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_full && !write_illegal |-> w_data_q == '0);

  a_illegal_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_illegal |=> fault_o);

  a_key_write_full_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_wr_o.valid |-> w_strb_q == 4'hF);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_ctx
    a_ring_size_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_log2_q[ctx] <= MaxRingLog2);

    a_ring_base_aligned :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      (ring_base_q[ctx][31:0] & ~LoMask) == '0
    );

    a_abort_is_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) abort_q[ctx] |=> !abort_q[ctx]);

    a_cons_write_pulse :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ring_cfg_o[ctx].cons_write |=> !ring_cfg_o[ctx].cons_write
    );

    a_irq_set_wins :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ring_sts_i[ctx].done_pulse |=> irq_status_q[ctx]
    );
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
