// ============================================================================
// bdl_axi_mgr.sv : shared AXI4 manager of both rings
// ============================================================================

module bdl_axi_mgr
  import bdl_pkg::*;
#(
    parameter type axi_req_t = bdl_axi_req_t,
    parameter type axi_rsp_t = bdl_axi_rsp_t,
    parameter int unsigned MaxReads = 4,
    parameter int unsigned CtxReads = 2,
    localparam int unsigned CountW = $clog2(MaxReads + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 manager port
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Read requests of each ring
    input  logic [NUM_CTX-1:0]       rd_req_valid_i,
    input  logic [NUM_CTX-1:0][63:0] rd_req_addr_i,
    input  logic [NUM_CTX-1:0][ 7:0] rd_req_len_i,
    output logic [NUM_CTX-1:0]       rd_req_ready_o,
    input  logic [NUM_CTX-1:0]       rd_drop_i,

    // Read beats
    output logic  [NUM_CTX-1:0] rd_valid_o,
    output word_t               rd_data_o,
    output logic  [        1:0] rd_resp_o,
    output logic                rd_last_o,

    // Write requests and data of each ring
    input  logic  [NUM_CTX-1:0]       wr_req_valid_i,
    input  logic  [NUM_CTX-1:0][63:0] wr_req_addr_i,
    input  logic  [NUM_CTX-1:0][ 7:0] wr_req_len_i,
    output logic  [NUM_CTX-1:0]       wr_req_ready_o,
    input  word_t [NUM_CTX-1:0]       wr_data_i,
    input  logic  [NUM_CTX-1:0][ 7:0] wr_strb_i,
    output logic  [NUM_CTX-1:0]       wr_take_o,
    output logic  [NUM_CTX-1:0]       wr_done_o,

    // Write responses
    output logic [NUM_CTX-1:0] wr_rsp_valid_o,
    output logic [        1:0] wr_rsp_resp_o,

    // Transfers in flight
    output logic [NUM_CTX-1:0][CountW-1:0] rd_count_o,
    output logic [NUM_CTX-1:0][CountW-1:0] wr_count_o,

    // Alarm
    output logic fault_o
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam logic [2:0] AxiSize8 = 3'd3;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;

  // Address beat of an INCR burst of 8-byte beats
  function automatic bdl_axi_ax_t burst_address(input logic ctx, input logic [63:0] addr,
                                                input logic [7:0] len);
    bdl_axi_ax_t ax;
    ax       = '0;
    ax.id    = axi_id_t'(ctx);
    ax.addr  = addr;
    ax.len   = len;
    ax.size  = AxiSize8;
    ax.burst = AXI_BURST_INCR;
    ax.cache = AxiCache;
    ax.prot  = AxiProt;
    return ax;
  endfunction
  localparam int unsigned BeatW = 9;
  localparam logic [CountW-1:0] CountMax = CountW'(MaxReads);
  localparam logic [CountW-1:0] CtxCountMax = CountW'(CtxReads);
  localparam int unsigned BurstStateW = 3;

  // A waiting request sees at most this many grants to the other context
  localparam int unsigned FairGrants = 1;

  // Even-weight codes, so any single flipped bit lands on an illegal state
  typedef enum logic [BurstStateW-1:0] {
    BURST_IDLE  = 3'b000,
    BURST_DATA  = 3'b011,
    BURST_FLUSH = 3'b101
  } burst_state_e;

  typedef logic [BurstStateW-1:0] burst_code_t;

  typedef logic [NUM_CTX-1:0] ctx_mask_t;

  // Two-way round robin, priority side first
  function automatic logic pick(input ctx_mask_t req, input logic prio);
    return req[prio] ? prio : !prio;
  endfunction

  // ==========================================================================
  // Response acceptance
  // ==========================================================================
  // RREADY and BREADY come from this flop, so they are low in reset and in
  // the first cycle after it, and high from then on. Beats offered while they
  // are low are not taken and count nowhere.
  logic accept_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  logic                                  r_ctx;
  logic                                  r_fire;
  ctx_mask_t                             rd_dec;
  logic                                  ar_valid_q;
  bdl_axi_ax_t                           ar_q;
  logic                                  ar_prio_q;
  logic        [NUM_CTX-1:0][CountW-1:0] rd_count_q;
  logic        [   CountW:0]             rd_total;
  ctx_mask_t                             ar_req;
  logic                                  ar_free;
  logic                                  ar_grant;
  logic                                  ar_ctx;

  // A context at its own read limit leaves the channel to the other one. A
  // read whose last beat is taken in this cycle no longer counts, so its
  // context can be granted the next read in that cycle. The grant then waits
  // on RVALID and RLAST as it already waits on ARREADY.
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ar_req[ctx] = rd_req_valid_i[ctx] && ((rd_count_q[ctx] < CtxCountMax) || rd_dec[ctx]);
    end
  end

  assign rd_total = {1'b0, rd_count_q[0]} + {1'b0, rd_count_q[1]};
  assign ar_free  = !ar_valid_q || axi_rsp_i.ar_ready;
  assign ar_ctx   = pick(ar_req, ar_prio_q);
  assign ar_grant = ar_free && ((rd_total < (CountW + 1)'(MaxReads)) || (|rd_dec)) && |ar_req;

  always_comb begin
    rd_req_ready_o = '0;
    rd_req_ready_o[ar_ctx] = ar_grant;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_prio_q  <= 1'b0;
    end else if (ar_grant) begin
      ar_valid_q <= 1'b1;
      ar_q       <= burst_address(ar_ctx, rd_req_addr_i[ar_ctx], rd_req_len_i[ar_ctx]);
      ar_prio_q  <= !ar_ctx;
    end else if (axi_rsp_i.ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // RREADY stays high out of reset because the rings take a beat in every
  // cycle. A beat of a dropping context never enters the data register.
  logic        r_keep;
  logic        rd_valid_q;
  logic        rd_ctx_q;
  word_t       rd_data_q;
  logic  [1:0] rd_resp_q;
  logic        rd_last_q;

  assign r_ctx  = axi_rsp_i.r_id[0];
  assign r_fire = axi_rsp_i.r_valid && accept_q;
  assign r_keep = r_fire && !rd_drop_i[r_ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_ctx_q   <= 1'b0;
      rd_data_q  <= '0;
      rd_resp_q  <= '0;
      rd_last_q  <= 1'b0;
    end else if (r_keep) begin
      rd_valid_q <= 1'b1;
      rd_ctx_q   <= r_ctx;
      rd_data_q  <= axi_rsp_i.r_data;
      rd_resp_q  <= axi_rsp_i.r_resp;
      rd_last_q  <= axi_rsp_i.r_last;
    end else begin
      rd_valid_q <= 1'b0;
      rd_ctx_q   <= 1'b0;
      rd_data_q  <= '0;
      rd_resp_q  <= '0;
      rd_last_q  <= 1'b0;
    end
  end

  always_comb begin
    rd_valid_o = '0;
    rd_valid_o[rd_ctx_q] = rd_valid_q;
  end

  assign rd_data_o = rd_data_q;
  assign rd_resp_o = rd_resp_q;
  assign rd_last_o = rd_last_q;

  // Reads in flight, counted from the grant to the last beat
  ctx_mask_t rd_inc;

  always_comb begin
    rd_inc = '0;
    rd_inc[ar_ctx] = ar_grant;
    rd_dec = '0;
    rd_dec[r_ctx] = r_fire && axi_rsp_i.r_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (rd_inc[ctx] && !rd_dec[ctx]) begin
          rd_count_q[ctx] <= rd_count_q[ctx] + 1'b1;
        end else if (!rd_inc[ctx] && rd_dec[ctx]) begin
          rd_count_q[ctx] <= rd_count_q[ctx] - 1'b1;
        end
      end
    end
  end

  assign rd_count_o = rd_count_q;

  // ==========================================================================
  // Write address and data
  // ==========================================================================
  logic                                  aw_valid_q;
  bdl_axi_ax_t                           aw_q;
  logic                                  aw_prio_q;
  burst_code_t                           burst_state_q;
  logic                                  burst_ctx_q;
  ctx_mask_t                             poison_q;
  logic                                  burst_illegal;
  logic                                  burst_on;
  logic                                  fault_q;
  logic        [  BeatW-1:0]             beats_left_q;
  logic        [NUM_CTX-1:0][CountW-1:0] wr_count_q;
  ctx_mask_t                             aw_req;
  logic                                  aw_grant;
  logic                                  aw_ctx;
  logic                                  w_valid_q;
  word_t                                 w_data_q;
  logic        [        7:0]             w_strb_q;
  logic                                  w_last_q;
  logic                                  w_fire;
  logic                                  w_load;
  ctx_mask_t                             wr_done_q;
  logic                                  b_ctx;
  logic                                  b_take;

  assign b_ctx  = axi_rsp_i.b_id[0];
  assign b_take = axi_rsp_i.b_valid && accept_q;

  // One burst at a time, and a context never exceeds its write counter
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      aw_req[ctx] = wr_req_valid_i[ctx] && (wr_count_q[ctx] != CountMax);
    end
  end

  // Plain case so that synthesis keeps the default branch for illegal codes
  always_comb begin
    case (burst_state_q)
      BURST_IDLE, BURST_DATA, BURST_FLUSH: begin
        burst_illegal = 1'b0;
      end
      default: begin
        burst_illegal = 1'b1;
      end
    endcase
  end

  assign burst_on = (burst_state_q == BURST_DATA) || (burst_state_q == BURST_FLUSH);

  assign aw_ctx   = pick(aw_req, aw_prio_q);
  assign aw_grant = (burst_state_q == BURST_IDLE) && !aw_valid_q && |aw_req;
  assign w_fire   = w_valid_q && axi_rsp_i.w_ready;
  assign w_load   = burst_on && (beats_left_q != '0) && (!w_valid_q || axi_rsp_i.w_ready);

  always_comb begin
    wr_req_ready_o = '0;
    wr_req_ready_o[aw_ctx] = aw_grant;
    wr_take_o = '0;
    wr_take_o[burst_ctx_q] = w_load && (burst_state_q == BURST_DATA);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_prio_q  <= 1'b0;
    end else if (aw_grant) begin
      aw_valid_q <= 1'b1;
      aw_q       <= burst_address(aw_ctx, wr_req_addr_i[aw_ctx], wr_req_len_i[aw_ctx]);
      aw_prio_q  <= !aw_ctx;
    end else if (axi_rsp_i.aw_ready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Burst in progress, from the grant to the last W handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_state_q <= BURST_IDLE;
      burst_ctx_q   <= 1'b0;
      beats_left_q  <= '0;
      poison_q      <= '0;
    end else begin
      if (w_load) begin
        beats_left_q <= beats_left_q - 1'b1;
      end

      case (burst_state_q)
        BURST_IDLE: begin
          if (aw_grant) begin
            burst_state_q <= BURST_DATA;
            burst_ctx_q   <= aw_ctx;
            beats_left_q  <= BeatW'(wr_req_len_i[aw_ctx]) + 1'b1;
          end
        end

        BURST_DATA, BURST_FLUSH: begin
          if (w_fire && w_last_q) begin
            burst_state_q <= BURST_IDLE;
            burst_ctx_q   <= 1'b0;
          end
        end

        // A burst whose AW may already be out must still get all its W beats,
        // or the subordinate would take the next burst's beats for it. The
        // rest go out with no strobes, and the burst's response reaches the
        // ring as SLVERR.
        default: begin
          if ((beats_left_q != '0) || w_valid_q) begin
            burst_state_q <= BURST_FLUSH;
          end else begin
            burst_state_q <= BURST_IDLE;
            burst_ctx_q   <= 1'b0;
          end
          if (beats_left_q != '0) begin
            poison_q[burst_ctx_q] <= 1'b1;
          end
        end
      endcase

      if (b_take) begin
        poison_q[b_ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= burst_illegal;
    end
  end

  assign fault_o = fault_q;

  // W data register, cleared after every beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_data_q  <= (burst_state_q == BURST_DATA) ? wr_data_i[burst_ctx_q] : '0;
      w_strb_q  <= (burst_state_q == BURST_DATA) ? wr_strb_i[burst_ctx_q] : '0;
      w_last_q  <= (beats_left_q == BeatW'(1));
    end else if (w_fire) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      w_last_q  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_q <= '0;
    end else begin
      wr_done_q <= '0;
      wr_done_q[burst_ctx_q] <= w_fire && w_last_q;
    end
  end

  assign wr_done_o = wr_done_q;

  // ==========================================================================
  // Write responses
  // ==========================================================================
  ctx_mask_t       b_valid_q;
  logic      [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q        <= '0;
      b_valid_q[b_ctx] <= b_take;
      b_resp_q         <= !b_take ? 2'b00 : poison_q[b_ctx] ? AXI_RESP_SLVERR : axi_rsp_i.b_resp;
    end
  end

  assign wr_rsp_valid_o = b_valid_q;
  assign wr_rsp_resp_o  = b_resp_q;

  // Writes in flight, counted from the grant to the response
  ctx_mask_t wr_inc;
  ctx_mask_t wr_dec;

  always_comb begin
    wr_inc = '0;
    wr_inc[aw_ctx] = aw_grant;
    wr_dec = '0;
    wr_dec[b_ctx] = b_take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (wr_inc[ctx] && !wr_dec[ctx]) begin
          wr_count_q[ctx] <= wr_count_q[ctx] + 1'b1;
        end else if (!wr_inc[ctx] && wr_dec[ctx]) begin
          wr_count_q[ctx] <= wr_count_q[ctx] - 1'b1;
        end
      end
    end
  end

  assign wr_count_o = wr_count_q;

  // ==========================================================================
  // AXI4 request
  // ==========================================================================
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar_q;
    axi_req_o.ar_valid = ar_valid_q;
    axi_req_o.r_ready  = accept_q;
    axi_req_o.aw       = aw_q;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.w_data   = w_data_q;
    axi_req_o.w_strb   = w_strb_q;
    axi_req_o.w_last   = w_last_q;
    axi_req_o.w_valid  = w_valid_q;
    axi_req_o.b_ready  = accept_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The assertions sample the reset that the flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  // Shadow counts of the AXI4 port itself
  logic [CountW:0] axi_reads_q;
  logic [BeatW-1:0] w_count_q;
  logic [7:0] burst_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_reads_q <= '0;
      w_count_q   <= '0;
      burst_len_q <= '0;
    end else begin
      axi_reads_q <= axi_reads_q
          + (CountW + 1)'(axi_req_o.ar_valid && axi_rsp_i.ar_ready)
          - (CountW + 1)'(axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r_last);
      if (aw_grant) begin
        burst_len_q <= wr_req_len_i[aw_ctx];
      end
      if (w_fire) begin
        w_count_q <= w_last_q ? '0 : w_count_q + 1'b1;
      end
    end
  end

  // Readies low in reset and high out of it
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.r_ready && !axi_req_o.b_ready);
  a_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> axi_req_o.r_ready && axi_req_o.b_ready);

  // Handshake stability
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=>
      axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=>
      axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=>
      axi_req_o.w_valid && $stable(
      axi_req_o.w_data
  ) && $stable(
      axi_req_o.w_strb
  ) && $stable(
      axi_req_o.w_last
  ));

  // Outstanding reads
  a_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (axi_reads_q <= (CountW + 1)'(MaxReads)) && (rd_total <= (CountW + 1)'(MaxReads)));

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_ctx_reads
    a_ctx_reads_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_count_q[ctx] <= CtxCountMax);
    a_ctx_grant_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_req_ready_o[ctx] |-> (rd_count_q[ctx] < CtxCountMax) || rd_dec[ctx]);
  end
  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (axi_rsp_i.r_id[AXI_ID_W-1:1] == '0) && (rd_count_q[r_ctx] != '0));
  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_take |-> (axi_rsp_i.b_id[AXI_ID_W-1:1] == '0) && (wr_count_q[b_ctx] != '0));

  // Burst shape and 4 KiB boundary
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> (axi_req_o.ar.size == AxiSize8) && (axi_req_o.ar.burst == AXI_BURST_INCR)
      && (axi_req_o.ar.addr[2:0] == 3'd0)
      && ({1'b0, axi_req_o.ar.addr[11:3]} + {2'b0, axi_req_o.ar.len} < 10'd512));
  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> (axi_req_o.aw.size == AxiSize8) && (axi_req_o.aw.burst == AXI_BURST_INCR)
      && (axi_req_o.aw.addr[2:0] == 3'd0)
      && ({1'b0, axi_req_o.aw.addr[11:3]} + {2'b0, axi_req_o.aw.len} < 10'd512));

  // W beats against AWLEN
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire |-> (w_last_q == (w_count_q == BeatW'(burst_len_q))));
  a_w_in_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_q |-> (burst_state_q != BURST_IDLE));

  // Flushed beats carry nothing and go to no ring
  a_flush_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (burst_state_q == BURST_FLUSH) |-> (wr_take_o == '0));

  a_illegal_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_illegal |=> fault_o);

  // Fairness: grants to the other context while a request of this one waits
  // below its own read limit
  localparam int unsigned PassW = 2;
  logic [NUM_CTX-1:0][PassW-1:0] rd_passed_q;
  logic [NUM_CTX-1:0][PassW-1:0] wr_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_passed_q <= '0;
      wr_passed_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (!ar_req[ctx] || rd_req_ready_o[ctx]) begin
          rd_passed_q[ctx] <= '0;
        end else if (ar_grant && (rd_passed_q[ctx] != '1)) begin
          rd_passed_q[ctx] <= rd_passed_q[ctx] + 1'b1;
        end
        if (!aw_req[ctx] || wr_req_ready_o[ctx]) begin
          wr_passed_q[ctx] <= '0;
        end else if (aw_grant && (wr_passed_q[ctx] != '1)) begin
          wr_passed_q[ctx] <= wr_passed_q[ctx] + 1'b1;
        end
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_fair
    a_read_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_passed_q[ctx] <= PassW'(FairGrants));
    a_write_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_passed_q[ctx] <= PassW'(FairGrants));
  end

  // Data registers hold nothing between transfers
  a_w_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !w_valid_q |-> (w_data_q == '0) && (w_strb_q == '0));
  a_r_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_valid_q |-> (rd_data_q == '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
