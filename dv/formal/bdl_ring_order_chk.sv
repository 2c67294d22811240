// ============================================================================
// bdl_ring_order_chk.sv : ring order checker of both contexts
// ============================================================================

// Watches the AXI4 port, the job interfaces and the ring-to-manager nets of
// bdl_bus. The same checker is proved by SymbiYosys and bound into the bus
// and top-level testbenches. The lemmas tie the checker's own state to the
// ring and manager registers, so that the proof closes by induction.
module bdl_ring_order_chk
  import bdl_pkg::*;
#(
    parameter int unsigned       TagW        = 16,
    parameter int unsigned       EntryAddrW  = 64,
    parameter int unsigned       StatusAddrW = 64,
    parameter int unsigned       CountW      = 3,
    parameter logic        [8:0] Checks      = '1,
    parameter bit                Lemmas      = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus ports
    input bdl_axi_req_t                axi_req_i,
    input bdl_axi_rsp_t                axi_rsp_i,
    input bdl_ring_cfg_t [NUM_CTX-1:0] ring_cfg_i,
    input bdl_ring_sts_t [NUM_CTX-1:0] ring_sts_i,
    input logic          [NUM_CTX-1:0] desc_valid_i,
    input bdl_desc_t     [NUM_CTX-1:0] desc_i,
    input logic          [NUM_CTX-1:0] desc_ready_i,
    input logic          [NUM_CTX-1:0] done_valid_i,
    input bdl_job_done_t [NUM_CTX-1:0] done_i,
    input logic          [NUM_CTX-1:0] done_ready_i,

    // Ring to manager
    input logic  [NUM_CTX-1:0]       rd_req_valid_i,
    input logic  [NUM_CTX-1:0][63:0] rd_req_addr_i,
    input logic  [NUM_CTX-1:0][ 7:0] rd_req_len_i,
    input logic  [NUM_CTX-1:0]       rd_req_ready_i,
    input logic  [NUM_CTX-1:0]       rd_valid_i,
    input word_t                     rd_data_i,
    input logic                      rd_last_i,
    input logic  [NUM_CTX-1:0]       rd_drop_i,
    input logic  [NUM_CTX-1:0]       wr_req_valid_i,
    input logic  [NUM_CTX-1:0][63:0] wr_req_addr_i,
    input logic  [NUM_CTX-1:0][ 7:0] wr_req_len_i,
    input logic  [NUM_CTX-1:0]       wr_req_ready_i,
    input logic  [NUM_CTX-1:0]       wr_rsp_valid_i,
    input logic  [        1:0]       wr_rsp_resp_i,

    // Ring and manager registers, read by the lemmas only
    input logic         [NUM_CTX-1:0][       4:0] ring_state_i,
    input logic         [NUM_CTX-1:0]             ring_job_i,
    input logic         [NUM_CTX-1:0]             ring_aborted_i,
    input status_word_t [NUM_CTX-1:0]             ring_status_i,
    input logic         [NUM_CTX-1:0][      63:0] ring_status_addr_i,
    input logic         [NUM_CTX-1:0][       2:0] fetch_beat_i,
    input desc_raw_t    [NUM_CTX-1:0]             fetch_raw_i,
    input logic         [NUM_CTX-1:0][CountW-1:0] rd_count_i,
    input logic         [NUM_CTX-1:0][CountW-1:0] wr_count_i,
    input logic         [        2:0]             burst_state_i,
    input logic                                   burst_ctx_i,
    input logic         [        8:0]             burst_left_i,
    input logic         [NUM_CTX-1:0]             poison_i
);

  localparam int unsigned TagBeat = 0;
  localparam int unsigned StatusBeat = 5;
  localparam logic [7:0] DescLen = 8'(DESC_BEATS - 1);
  localparam logic [7:0] StatusLen = 8'd0;
  localparam logic [7:0] ResultLen = 8'd3;

  // State codes of bdl_ring and bdl_axi_mgr. A change there breaks the
  // lemmas, so the proof fails rather than passes.
  typedef enum logic [4:0] {
    RING_IDLE       = 5'b00000,
    RING_DESC_REQ   = 5'b00011,
    RING_DESC_DATA  = 5'b00101,
    RING_DESC_CHECK = 5'b00110,
    RING_OFFER      = 5'b01001,
    RING_JOB        = 5'b01010,
    RING_RES_REQ    = 5'b01100,
    RING_RES_DATA   = 5'b10001,
    RING_STAT_REQ   = 5'b10010,
    RING_STAT_RSP   = 5'b10100
  } ring_state_e;

  localparam logic [2:0] BurstIdle = 3'b000;
  localparam logic [2:0] BurstData = 3'b011;

  // --------------------------------------------------------------------------
  // Write burst on the W channel
  // --------------------------------------------------------------------------
  // The manager runs one write burst at a time, so the W beats between a
  // grant and the next WLAST belong to the granted ring.
  logic w_ctx_q;
  logic w_status_q;
  logic w_fire;
  logic b_ok;

  assign w_fire = axi_req_i.w_valid && axi_rsp_i.w_ready;
  assign b_ok   = (axi_rsp_i.b_resp == AXI_RESP_OKAY) || (axi_rsp_i.b_resp == AXI_RESP_EXOKAY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ctx_q    <= 1'b0;
      w_status_q <= 1'b0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (wr_req_valid_i[ctx] && wr_req_ready_i[ctx]) begin
          w_ctx_q    <= 1'(ctx);
          w_status_q <= (wr_req_len_i[ctx] == StatusLen);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI4 transfers in flight, per ID
  // --------------------------------------------------------------------------
  // The proof environment reads these counts to hold the memory to the AXI4
  // rules, and the lemmas compare them with the manager's own counts.
  logic [NUM_CTX-1:0][CountW-1:0] reads_q;
  logic [NUM_CTX-1:0]             aw_done_q;
  logic [NUM_CTX-1:0]             w_done_q;
  logic                           ar_fire;
  logic                           aw_fire;
  logic                           r_end;
  logic                           b_fire;

  assign ar_fire = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign aw_fire = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign r_end   = axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r_last;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      aw_done_q <= '0;
      w_done_q  <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        reads_q[ctx] <= reads_q[ctx]
            + CountW'(ar_fire && (axi_req_i.ar.id[0] == 1'(ctx)))
            - CountW'(r_end && (axi_rsp_i.r_id[0] == 1'(ctx)));
      end
      if (aw_fire) begin
        aw_done_q[axi_req_i.aw.id[0]] <= 1'b1;
      end
      if (w_fire && axi_req_i.w_last) begin
        w_done_q[w_ctx_q] <= 1'b1;
      end
      if (b_fire) begin
        aw_done_q[axi_rsp_i.b_id[0]] <= 1'b0;
        w_done_q[axi_rsp_i.b_id[0]]  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-context observers
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] ok_fetch_entry;
  logic [NUM_CTX-1:0] ok_offer;
  logic [NUM_CTX-1:0] ok_result_req;
  logic [NUM_CTX-1:0] ok_status_req;
  logic [NUM_CTX-1:0] ok_status_beat;
  logic [NUM_CTX-1:0] ok_cons;
  logic [NUM_CTX-1:0] ok_one_write;
  logic [NUM_CTX-1:0] ok_abort_code;
  logic [NUM_CTX-1:0] ok_idle;
  logic [NUM_CTX-1:0] inv_state;
  logic [NUM_CTX-1:0] inv_read;
  logic [NUM_CTX-1:0] inv_fetch;
  logic [NUM_CTX-1:0] inv_job;
  logic [NUM_CTX-1:0] inv_write;
  logic               inv_burst;
  logic               burst_on;

  assign burst_on = (burst_state_i == BurstData);

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic                      job_q;
    logic                      capture_q;
    logic    [            2:0] beat_q;
    logic                      fetched_q;
    logic                      offered_q;
    logic                      ended_q;
    logic                      status_sent_q;
    logic                      status_out_q;
    logic                      write_out_q;
    logic    [       TagW-1:0] tag_q;
    logic    [StatusAddrW-1:0] status_addr_q;
    status_e                   done_code_q;
    logic                      ack_q;
    logic    [           15:0] acked_q;

    logic                      desc_req;
    logic                      desc_beat;
    logic                      offer_take;
    logic                      done_take;
    logic                      wr_grant;
    logic                      b_mine;
    logic                      cons_take;
    logic    [           15:0] cons_taken;
    logic    [           15:0] ring_mask;
    logic    [           63:0] entry_addr;
    status_e                   beat_code;

    assign desc_req = rd_req_valid_i[ctx] && !job_q;
    assign desc_beat = capture_q && rd_valid_i[ctx] && !rd_drop_i[ctx];
    assign offer_take = desc_valid_i[ctx] && desc_ready_i[ctx];
    assign done_take = done_valid_i[ctx] && done_ready_i[ctx];
    assign wr_grant = wr_req_valid_i[ctx] && wr_req_ready_i[ctx];
    assign b_mine = axi_rsp_i.b_valid && (axi_rsp_i.b_id == axi_id_t'(ctx));
    assign cons_take = ring_cfg_i[ctx].cons_write && !ring_cfg_i[ctx].run &&
        !ring_sts_i[ctx].busy;
    assign cons_taken = {
      ring_cfg_i[ctx].cons_strb[1] ? ring_cfg_i[ctx].cons_value[15:8] : acked_q[15:8],
      ring_cfg_i[ctx].cons_strb[0] ? ring_cfg_i[ctx].cons_value[7:0] : acked_q[7:0]
    };
    assign ring_mask = ~(16'hffff << ring_cfg_i[ctx].ring_log2);
    assign entry_addr = ring_cfg_i[ctx].ring_base
        + {42'd0, ring_sts_i[ctx].cons_idx & ring_mask, 6'd0};
    assign beat_code = status_e'(axi_req_i.w_data[7:0]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_q         <= 1'b0;
        capture_q     <= 1'b0;
        beat_q        <= '0;
        fetched_q     <= 1'b0;
        offered_q     <= 1'b0;
        ended_q       <= 1'b0;
        status_sent_q <= 1'b0;
        status_out_q  <= 1'b0;
        write_out_q   <= 1'b0;
        tag_q         <= '0;
        status_addr_q <= '0;
        done_code_q   <= ST_NONE;
        ack_q         <= 1'b0;
        acked_q       <= '0;
      end else begin
        // Job on the context, from the offer taken to the done taken
        if (offer_take) begin
          job_q     <= 1'b1;
          offered_q <= 1'b1;
        end
        if (done_take) begin
          job_q       <= 1'b0;
          ended_q     <= 1'b1;
          done_code_q <= done_i[ctx].code;
        end

        // Descriptor beats after a granted descriptor read
        if (desc_req && rd_req_ready_i[ctx]) begin
          capture_q     <= 1'b1;
          beat_q        <= '0;
          fetched_q     <= 1'b0;
          offered_q     <= 1'b0;
          ended_q       <= 1'b0;
          status_sent_q <= 1'b0;
        end else if (desc_beat) begin
          beat_q <= beat_q + 3'd1;
          if (beat_q == 3'(TagBeat)) begin
            tag_q <= rd_data_i[32+:TagW];
          end
          if (beat_q == 3'(StatusBeat)) begin
            status_addr_q <= rd_data_i[StatusAddrW-1:0];
          end
          if (rd_last_i) begin
            capture_q <= 1'b0;
            fetched_q <= 1'b1;
          end
        end

        // Writes in flight and acknowledged status words
        if (wr_grant) begin
          write_out_q <= 1'b1;
          if (wr_req_len_i[ctx] == StatusLen) begin
            status_sent_q <= 1'b1;
            status_out_q  <= 1'b1;
          end
        end
        // The manager and the ring each register the response once. A CONS
        // write taken by a stopped idle ring restarts the count from its
        // strobed bytes over the expected index.
        ack_q <= b_mine && status_out_q && b_ok;
        if (cons_take) begin
          acked_q <= cons_taken;
        end else if (ack_q) begin
          acked_q <= acked_q + 16'd1;
        end
        if (b_mine) begin
          write_out_q  <= 1'b0;
          status_out_q <= 1'b0;
        end
      end
    end

    // Every descriptor read names the entry at CONS
    assign ok_fetch_entry[ctx] = !desc_req ||
        ((rd_req_addr_i[ctx][EntryAddrW-1:0] == entry_addr[EntryAddrW-1:0]) &&
         (rd_req_len_i[ctx] == DescLen));

    // The offer carries the descriptor just fetched, once
    assign ok_offer[ctx] = !desc_valid_i[ctx] ||
        (fetched_q && !offered_q && (desc_i[ctx].tag[TagW-1:0] == tag_q));

    // A result follows the job of the descriptor just fetched
    assign ok_result_req[ctx] = !(wr_grant && (wr_req_len_i[ctx] == ResultLen)) ||
        (fetched_q && ended_q && !status_sent_q);

    // One status word per fetched descriptor, to its status address
    assign ok_status_req[ctx] = !(wr_grant && (wr_req_len_i[ctx] == StatusLen)) ||
        (fetched_q && !status_sent_q && (offered_q == ended_q) &&
         (wr_req_addr_i[ctx][StatusAddrW-1:0] == {status_addr_q[StatusAddrW-1:3], 3'd0}));

    // The status beat carries the tag and a code of this job
    assign ok_status_beat[ctx] = !(w_fire && w_status_q && (w_ctx_q == 1'(ctx))) ||
        ((axi_req_i.w_data[16+:TagW] == tag_q) && (axi_req_i.w_strb == 8'hff) &&
         (offered_q ? ((beat_code == done_code_q) || (beat_code == ST_ABORTED) ||
                       (beat_code == ST_BUS_ERR))
                    : (beat_code == ST_BAD_DESC)));

    // CONS counts the acknowledged status words from the last value taken
    assign ok_cons[ctx] = (ring_sts_i[ctx].cons_idx == acked_q);

    // A ring has one write in flight at most
    assign ok_one_write[ctx] = !(wr_grant && write_out_q);

    // The commit point decides between ABORTED and the job's own code
    logic abort_seen_q;
    logic status_grant;
    logic status_beat;

    assign status_grant = wr_grant && (wr_req_len_i[ctx] == StatusLen);
    assign status_beat  = w_fire && w_status_q && (w_ctx_q == 1'(ctx));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        abort_seen_q <= 1'b0;
      end else if (desc_req && rd_req_ready_i[ctx]) begin
        abort_seen_q <= 1'b0;
      end else if (ring_cfg_i[ctx].abort_req && !status_grant && !status_sent_q &&
                   (offer_take || offered_q)) begin
        abort_seen_q <= 1'b1;
      end
    end

    assign ok_abort_code[ctx] = !(status_beat && offered_q) ||
        (abort_seen_q ? (beat_code == ST_ABORTED) :
                        ((beat_code == done_code_q) || (beat_code == ST_BUS_ERR)));

    // A ring that reports idle has nothing of its own in flight, so a CONS
    // write taken then meets no transfer
    assign ok_idle[ctx] = ring_sts_i[ctx].busy ||
        (!rd_req_valid_i[ctx] && !wr_req_valid_i[ctx] && !desc_valid_i[ctx] && !job_q &&
         !write_out_q && (reads_q[ctx] == '0) &&
         !(axi_req_i.ar_valid && (axi_req_i.ar.id[0] == 1'(ctx))));

    // ------------------------------------------------------------------------
    // Lemmas
    // ------------------------------------------------------------------------
    ring_state_e state;
    logic        in_fetch;
    logic        described;
    logic        has_status;
    logic        writing;
    logic        waiting;
    logic        reads_quiet;
    logic        ar_mine;
    logic        aw_mine;
    logic        burst_mine;
    logic        status_code_ok;

    assign state = ring_state_e'(ring_state_i[ctx]);
    assign in_fetch = (state == RING_DESC_REQ) || (state == RING_DESC_DATA);
    assign described = (state == RING_OFFER) || (state == RING_JOB) || has_status;
    assign has_status = (state == RING_RES_REQ) || (state == RING_RES_DATA) ||
        (state == RING_STAT_REQ) || (state == RING_STAT_RSP);
    assign writing = (state == RING_RES_DATA) || (state == RING_STAT_RSP);
    assign waiting = writing && !wr_rsp_valid_i[ctx];
    assign reads_quiet = (rd_count_i[ctx] == '0) && !rd_valid_i[ctx];
    assign ar_mine = axi_req_i.ar_valid && (axi_req_i.ar.id[0] == 1'(ctx));
    assign aw_mine = axi_req_i.aw_valid && (axi_req_i.aw.id[0] == 1'(ctx));
    assign burst_mine = burst_on && (burst_ctx_i == 1'(ctx));
    assign status_code_ok = offered_q ?
        ((ring_status_i[ctx].code == done_code_q) || (ring_status_i[ctx].code == ST_ABORTED) ||
         (ring_status_i[ctx].code == ST_BUS_ERR)) :
        (ring_status_i[ctx].code == ST_BAD_DESC);

    // The ring holds a legal state code
    assign inv_state[ctx] = (state inside {RING_IDLE, RING_DESC_REQ, RING_DESC_DATA,
        RING_DESC_CHECK, RING_OFFER, RING_JOB, RING_RES_REQ, RING_RES_DATA, RING_STAT_REQ,
        RING_STAT_RSP});

    // Reads in flight match between the manager and the port
    assign inv_read[ctx] = ((CountW + 1)'(rd_count_i[ctx]) ==
                            (CountW + 1)'(reads_q[ctx]) + (CountW + 1)'(ar_mine)) &&
        (axi_req_i.r_ready || ((reads_q[ctx] == '0) && !aw_done_q[ctx] && !w_done_q[ctx]));

    // The checker takes the same descriptor beats as the ring. Outside the
    // descriptor read, no beat can reach a checker still capturing.
    assign inv_fetch[ctx] =
        (fetch_raw_i[ctx][TagBeat*WORD_W+32+:TagW] == tag_q) &&
        (fetch_raw_i[ctx][StatusBeat*WORD_W+:StatusAddrW] == status_addr_q) &&
        ((state != RING_DESC_REQ) || (fetch_beat_i[ctx] == '0)) &&
        ((state != RING_DESC_DATA) ||
         (capture_q && (beat_q == fetch_beat_i[ctx]) && !fetched_q)) &&
        (!capture_q || (state == RING_DESC_DATA) ||
         (((state == RING_IDLE) || (state == RING_DESC_REQ)) && (rd_drop_i[ctx] || reads_quiet))) &&
        (in_fetch || (state == RING_IDLE) || fetched_q) &&
        (!((state == RING_DESC_DATA) || (state == RING_DESC_CHECK)) ||
         (!offered_q && !ended_q && !status_sent_q));

    // From the check of a descriptor to its status write, the ring holds
    // the tag, status address and code that the checker expects
    assign inv_job[ctx] = (job_q == (state == RING_JOB)) &&
        (!described || (!capture_q &&
          (desc_i[ctx].tag[TagW-1:0] == tag_q) &&
          (ring_status_addr_i[ctx][StatusAddrW-1:0] == status_addr_q) &&
          (ring_status_addr_i[ctx][2:0] == 3'd0))) &&
        ((state != RING_OFFER) || (!offered_q && !ended_q && !status_sent_q)) &&
        ((state != RING_JOB) || (offered_q && !ended_q && !status_sent_q && ring_job_i[ctx])) &&
        (!((state == RING_RES_REQ) || (state == RING_RES_DATA)) ||
         (offered_q && ended_q && !status_sent_q && ring_job_i[ctx])) &&
        ((state != RING_STAT_REQ) || !status_sent_q) &&
        ((state != RING_STAT_RSP) || status_sent_q) &&
        (!((state == RING_DESC_DATA) || (state == RING_DESC_CHECK) || (state == RING_OFFER)) ||
         !abort_seen_q) &&
        (!((state == RING_JOB) || has_status) || !offered_q ||
         (ring_aborted_i[ctx] == abort_seen_q)) &&
        (ring_job_i[ctx] || !ring_aborted_i[ctx]) &&
        ((state == RING_JOB) || has_status || !ring_aborted_i[ctx]) &&
        (!(has_status && offered_q) ||
         (abort_seen_q ? (ring_status_i[ctx].code == ST_ABORTED) :
                         ((ring_status_i[ctx].code == done_code_q) ||
                          (ring_status_i[ctx].code == ST_BUS_ERR)))) &&
        (!has_status || ((offered_q == ended_q) && (ring_job_i[ctx] == offered_q) &&
          (ring_status_i[ctx].tag[TagW-1:0] == tag_q) && status_code_ok));

    // A ring has a write in flight exactly while it waits for the response,
    // and the W register holds its status word during a status burst
    assign inv_write[ctx] =
        (wr_count_i[ctx] == CountW'(waiting)) &&
        (writing || !wr_rsp_valid_i[ctx]) &&
        (waiting ? ((aw_mine != aw_done_q[ctx]) && (burst_mine != w_done_q[ctx])) :
                   (!aw_done_q[ctx] && !w_done_q[ctx] && !aw_mine && !burst_mine)) &&
        (!burst_mine || (state == (w_status_q ? RING_STAT_RSP : RING_RES_DATA))) &&
        (!(burst_mine && w_status_q && axi_req_i.w_valid) ||
         ((axi_req_i.w_data == ring_status_i[ctx]) && (axi_req_i.w_strb == 8'hff))) &&
        (write_out_q == waiting) &&
        (status_out_q == (waiting && (state == RING_STAT_RSP))) &&
        (ack_q == ((state == RING_STAT_RSP) && wr_rsp_valid_i[ctx] &&
                   ((wr_rsp_resp_i == AXI_RESP_OKAY) || (wr_rsp_resp_i == AXI_RESP_EXOKAY))));
  end

  // The manager runs one legal burst, whose W register empties at its end
  assign inv_burst = ((burst_state_i == BurstIdle) || burst_on) && (poison_i == '0) &&
      (!burst_on || (w_ctx_q == burst_ctx_i)) &&
      (!axi_req_i.w_valid || burst_on) &&
      (!(axi_req_i.w_valid && axi_req_i.w_last) || (burst_left_i == '0)) &&
      (!axi_req_i.ar_valid || (axi_req_i.ar.id[AXI_ID_W-1:1] == '0)) &&
      (!axi_req_i.aw_valid || (axi_req_i.aw.id[AXI_ID_W-1:1] == '0));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifdef FORMAL
  // The proof may split the checks over several runs
  always_comb begin
    if (rst_ni) begin
      if (Checks[0]) assert (&ok_fetch_entry);
      if (Checks[1]) assert (&ok_offer);
      if (Checks[2]) assert (&ok_result_req);
      if (Checks[3]) assert (&ok_status_req);
      if (Checks[4]) assert (&ok_status_beat);
      if (Checks[5]) assert (&ok_cons);
      if (Checks[6]) assert (&ok_one_write);
      if (Checks[7]) assert (&ok_abort_code);
      if (Checks[8]) assert (&ok_idle);
      if (Lemmas) begin
        assert (&inv_state);
        assert (&inv_read);
        assert (&inv_fetch);
        assert (&inv_job);
        assert (&inv_write);
        assert (inv_burst);
      end
    end
  end
`else
  // The assertions sample the reset that the flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  fetch_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_fetch_entry);
  offer_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_offer);
  result_req_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_result_req);
  status_req_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_status_req);
  status_beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_status_beat);
  cons_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_cons);
  one_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_one_write);
  abort_code_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_abort_code);
  idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &ok_idle);

  // Lemmas of the proof. The testbenches force illegal state codes, which
  // no run reaches, so the lemmas are not checked from the first illegal
  // code of a ring or the manager until the next reset. The proof shows that
  // every code stays legal.
  logic upset_q;
  logic upset;

  assign upset = upset_q || !(&inv_state) ||
      !((burst_state_i == BurstIdle) || (burst_state_i == BurstData));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upset_q <= 1'b0;
    end else if (upset) begin
      upset_q <= 1'b1;
    end
  end

  inv_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &inv_read);
  inv_fetch_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &inv_fetch);
  inv_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &inv_job);
  inv_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) &inv_write);
  inv_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || upset) inv_burst);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
