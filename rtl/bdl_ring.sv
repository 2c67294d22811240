// ============================================================================
// bdl_ring.sv : descriptor ring and job transfers of one context
// ============================================================================

module bdl_ring
  import bdl_pkg::*;
#(
    parameter bdl_cfg_t    Cfg    = bdl_pkg::BDL_CFG_DEFAULT,
    parameter int unsigned CountW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Control
    input  phase_t        phase_i,
    input  bdl_ring_cfg_t cfg_i,
    output bdl_ring_sts_t sts_o,
    input  logic          halt_i,

    // Context job interface
    output logic           desc_valid_o,
    output bdl_desc_t      desc_o,
    input  logic           desc_ready_i,
    input  logic           fetch_i,
    output bdl_opnd_beat_t opnd_o,
    output logic           opnd_done_o,
    output logic           opnd_err_o,
    output logic           abort_o,
    input  logic           done_valid_i,
    input  bdl_job_done_t  done_i,
    output logic           done_ready_o,
    input  fe_t            result_i,
    output logic           result_clear_o,
    output logic           commit_o,
    output logic           late_abort_o,

    // Hash unit message stream
    input  logic  [HASH_SPACE_W-1:0] hash_space_i,
    output logic                     hash_claim_o,
    output logic  [             3:0] hash_claim_len_o,
    output logic                     hash_beat_valid_o,
    output word_t                    hash_beat_o,

    // Manager read side
    output logic         rd_req_valid_o,
    output logic  [63:0] rd_req_addr_o,
    output logic  [ 7:0] rd_req_len_o,
    input  logic         rd_req_ready_i,
    output logic         rd_drop_o,
    input  logic         rd_valid_i,
    input  word_t        rd_data_i,
    input  logic  [ 1:0] rd_resp_i,
    input  logic         rd_last_i,

    // Manager write side
    output logic         wr_req_valid_o,
    output logic  [63:0] wr_req_addr_o,
    output logic  [ 7:0] wr_req_len_o,
    input  logic         wr_req_ready_i,
    output word_t        wr_data_o,
    output logic  [ 7:0] wr_strb_o,
    input  logic         wr_take_i,
    input  logic         wr_done_i,
    input  logic         wr_rsp_valid_i,
    input  logic  [ 1:0] wr_rsp_resp_i,

    // Transfers in flight
    input logic [CountW-1:0] rd_count_i,
    input logic [CountW-1:0] wr_count_i,

    // Alarm
    output logic fault_o
);

  // --------------------------------------------------------------------------
  // Types and constants
  // --------------------------------------------------------------------------
  localparam int unsigned StateW = 5;

  // Even-weight codes, so any single flipped bit lands on an illegal state
  typedef enum logic [StateW-1:0] {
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

  typedef logic [StateW-1:0] ring_code_t;

  localparam logic [7:0] ResultLen = 8'd3;
  localparam logic [7:0] StatusLen = 8'd0;
  localparam logic [7:0] FullStrb = 8'hff;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // The state flop is a plain vector so that any code, legal or not, can be
  // held and then detected by the decode below.
  ring_code_t          state_q;
  logic         [15:0] cons_q;
  logic                run_q;
  logic                halted_q;
  status_e             err_code_q;
  logic         [15:0] err_idx_q;
  logic         [31:0] last_cycles_q;
  logic                done_pulse_q;
  logic                error_pulse_q;

  bdl_desc_t           desc_q;
  logic         [63:0] status_addr_q;
  logic                job_q;
  logic                ctx_job_q;
  logic                discard_q;
  logic                fault_q;
  logic                aborted_q;
  logic                abort_q;

  logic         [ 1:0] res_beat_q;
  status_word_t        status_q;
  logic                commit_q;
  logic                late_abort_q;
  logic                result_clear_q;

  // ==========================================================================
  // State decode
  // ==========================================================================
  logic                state_illegal;

  // Plain case so that synthesis keeps the default branch for illegal codes
  always_comb begin
    case (state_q)
      RING_IDLE, RING_DESC_REQ, RING_DESC_DATA, RING_DESC_CHECK, RING_OFFER, RING_JOB,
      RING_RES_REQ, RING_RES_DATA, RING_STAT_REQ, RING_STAT_RSP: begin
        state_illegal = 1'b0;
      end
      default: begin
        state_illegal = 1'b1;
      end
    endcase
  end

  // ==========================================================================
  // Fetch and abort conditions
  // ==========================================================================
  logic    [15:0] ring_mask;
  logic    [15:0] entry;
  logic           run_rise;
  logic           fetch_start;
  logic           abort;
  logic           rd_beat;
  logic           rd_err;
  logic           dropping;
  logic           job_result;
  logic           wr_rsp_ok;
  logic           done_fire;
  logic           with_result;
  status_e        done_code;
  logic    [ 7:0] done_index;
  logic           busy;
  logic           cons_load;
  logic    [15:0] cons_written;

  assign ring_mask = ~(16'hffff << cfg_i.ring_log2);
  assign entry = cons_q & ring_mask;
  assign run_rise = cfg_i.run && !run_q;
  assign abort = cfg_i.abort_req;
  assign wr_rsp_ok = (wr_rsp_resp_i == AXI_RESP_OKAY) || (wr_rsp_resp_i == AXI_RESP_EXOKAY);

  assign fetch_start = (state_q == RING_IDLE) && cfg_i.run && !halted_q && !halt_i
      && !abort && (cfg_i.prod_idx != cons_q) && (rd_count_i == '0) && (wr_count_i == '0)
      && !dropping && (phase_i == '0);

  // An abort and a done handshake never meet in one cycle
  assign done_ready_o = (state_q == RING_JOB) && !abort && !abort_q;
  assign done_fire = done_valid_i && done_ready_o;
  assign with_result = done_i.has_result && job_result && !aborted_q;
  assign done_code = aborted_q ? ST_ABORTED : done_i.code;
  assign done_index = ((done_code == ST_INVALID) && (desc_q.mode == MODE_BATCH)) ? done_i.index : '0;

  // The host sets CONS only on a stopped ring with nothing in flight, which
  // cannot start a fetch in the same cycle
  assign busy = (state_q != RING_IDLE) || (rd_count_i != '0) || (wr_count_i != '0) || dropping;
  assign cons_load = cfg_i.cons_write && !cfg_i.run && !busy;
  assign cons_written = {
    cfg_i.cons_strb[1] ? cfg_i.cons_value[15:8] : cons_q[15:8],
    cfg_i.cons_strb[0] ? cfg_i.cons_value[7:0] : cons_q[7:0]
  };

  // ==========================================================================
  // Descriptor and operand reads
  // ==========================================================================
  logic      desc_err;
  logic      desc_bad;
  logic      bad_status_addr;
  bdl_desc_t desc_dec;

  bdl_ring_fetch #(
      .Cfg   (Cfg),
      .CountW(CountW)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_base_i      (cfg_i.ring_base),
      .entry_i          (entry),
      .start_i          (fetch_start),
      .load_i           ((state_q == RING_OFFER) && desc_ready_i),
      .desc_req_i       (state_q == RING_DESC_REQ),
      .desc_data_i      (state_q == RING_DESC_DATA),
      .job_i            (state_q == RING_JOB),
      .state_illegal_i  (state_illegal),
      .abort_i          (abort),
      .done_fire_i      (done_fire),
      .aborted_i        (aborted_q),
      .job_mode_i       (desc_q.mode),
      .job_bases_i      (desc_q.num_bases),
      .job_opnd_addr_i  (desc_q.opnd_addr),
      .job_msg_len_i    (desc_q.msg_len),
      .job_dest_i       (desc_q.key_sel[1].en),
      .job_commit_i     (desc_q.ped_commit),
      .job_key_r_i      (desc_q.key_sel[0].en),
      .job_result_o     (job_result),
      .beat_o           (rd_beat),
      .beat_err_o       (rd_err),
      .desc_err_o       (desc_err),
      .desc_o           (desc_dec),
      .desc_bad_o       (desc_bad),
      .status_addr_bad_o(bad_status_addr),
      .fetch_i          (fetch_i),
      .opnd_o           (opnd_o),
      .opnd_done_o      (opnd_done_o),
      .opnd_err_o       (opnd_err_o),
      .hash_space_i     (hash_space_i),
      .hash_claim_o     (hash_claim_o),
      .hash_claim_len_o (hash_claim_len_o),
      .hash_beat_valid_o(hash_beat_valid_o),
      .hash_beat_o      (hash_beat_o),
      .rd_req_valid_o   (rd_req_valid_o),
      .rd_req_addr_o    (rd_req_addr_o),
      .rd_req_len_o     (rd_req_len_o),
      .rd_req_ready_i   (rd_req_ready_i),
      .rd_drop_o        (dropping),
      .rd_valid_i       (rd_valid_i),
      .rd_data_i        (rd_data_i),
      .rd_resp_i        (rd_resp_i),
      .rd_count_i       (rd_count_i)
  );

  // ==========================================================================
  // Write requests and data
  // ==========================================================================
  always_comb begin
    wr_req_valid_o = 1'b0;
    wr_req_addr_o  = '0;
    wr_req_len_o   = '0;
    if (state_q == RING_RES_REQ) begin
      wr_req_valid_o = 1'b1;
      wr_req_addr_o  = desc_q.result_addr;
      wr_req_len_o   = ResultLen;
    end else if (state_q == RING_STAT_REQ) begin
      wr_req_valid_o = 1'b1;
      wr_req_addr_o  = status_addr_q;
      wr_req_len_o   = StatusLen;
    end
  end

  // Beats cut by an abort carry no data and no strobes
  always_comb begin
    wr_data_o = '0;
    wr_strb_o = '0;
    if ((state_q == RING_RES_DATA) && !aborted_q) begin
      wr_data_o = result_i[res_beat_q*WORD_W+:WORD_W];
      wr_strb_o = FullStrb;
    end else if (state_q == RING_STAT_RSP) begin
      wr_data_o = status_q;
      wr_strb_o = FullStrb;
    end
  end

  // ==========================================================================
  // Ring state
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= RING_IDLE;
      cons_q         <= '0;
      run_q          <= 1'b0;
      halted_q       <= 1'b0;
      err_code_q     <= ST_NONE;
      err_idx_q      <= '0;
      last_cycles_q  <= '0;
      done_pulse_q   <= 1'b0;
      error_pulse_q  <= 1'b0;
      desc_q         <= '0;
      status_addr_q  <= '0;
      job_q          <= 1'b0;
      ctx_job_q      <= 1'b0;
      discard_q      <= 1'b0;
      aborted_q      <= 1'b0;
      abort_q        <= 1'b0;
      res_beat_q     <= '0;
      status_q       <= '0;
      commit_q       <= 1'b0;
      late_abort_q   <= 1'b0;
      result_clear_q <= 1'b0;
    end else begin
      run_q <= cfg_i.run;
      done_pulse_q <= 1'b0;
      error_pulse_q <= 1'b0;
      abort_q <= 1'b0;
      commit_q <= 1'b0;
      result_clear_q <= 1'b0;

      // A job whose done was taken turns ABORTED before its commit point. A
      // digest that the job wrote into a key slot is then taken back.
      late_abort_q   <= abort && job_q && !aborted_q &&
          ((state_q == RING_RES_REQ) || (state_q == RING_RES_DATA) ||
           ((state_q == RING_STAT_REQ) && !wr_req_ready_i));

      // Restart
      if (run_rise) begin
        halted_q   <= 1'b0;
        err_code_q <= ST_NONE;
        err_idx_q  <= '0;
      end

      // Every abort halts the ring
      if (abort) begin
        halted_q <= 1'b1;
      end

      // The context holds a job from the offer taken to the done taken
      if ((state_q == RING_OFFER) && desc_ready_i) begin
        ctx_job_q <= 1'b1;
      end else if (done_fire) begin
        ctx_job_q <= 1'b0;
      end

      case (state_q)
        RING_IDLE: begin
          if (fetch_start) begin
            state_q <= RING_DESC_REQ;
          end else if (cons_load) begin
            cons_q <= cons_written;
          end
        end

        RING_DESC_REQ: begin
          if (abort) begin
            state_q <= RING_IDLE;
          end else if (rd_req_ready_i) begin
            state_q <= RING_DESC_DATA;
          end
        end

        RING_DESC_DATA: begin
          if (abort) begin
            state_q <= RING_IDLE;
          end else if (rd_beat) begin
            if (rd_last_i) begin
              if (desc_err || rd_err) begin
                halted_q      <= 1'b1;
                err_code_q    <= ST_BUS_ERR;
                err_idx_q     <= cons_q;
                error_pulse_q <= 1'b1;
                state_q       <= RING_IDLE;
              end else begin
                state_q <= RING_DESC_CHECK;
              end
            end
          end
        end

        RING_DESC_CHECK: begin
          desc_q        <= desc_dec;
          status_addr_q <= desc_dec.status_addr;
          if (abort) begin
            state_q <= RING_IDLE;
          end else if (bad_status_addr) begin
            halted_q      <= 1'b1;
            err_code_q    <= ST_BAD_DESC;
            err_idx_q     <= cons_q;
            error_pulse_q <= 1'b1;
            state_q       <= RING_IDLE;
          end else if (desc_bad) begin
            job_q    <= 1'b0;
            status_q <= '{cycles: '0, tag: desc_dec.tag, index: '0, code: ST_BAD_DESC};
            state_q  <= RING_STAT_REQ;
          end else begin
            state_q <= RING_OFFER;
          end
        end

        RING_OFFER: begin
          if (desc_ready_i) begin
            job_q     <= 1'b1;
            aborted_q <= abort;
            abort_q   <= abort;
            state_q   <= RING_JOB;
          end else if (abort) begin
            state_q <= RING_IDLE;
          end
        end

        RING_JOB: begin
          if (abort && !aborted_q) begin
            aborted_q <= 1'b1;
            abort_q   <= 1'b1;
          end
          if (done_fire && discard_q) begin
            discard_q <= 1'b0;
            aborted_q <= 1'b0;
            state_q   <= RING_IDLE;
          end else if (done_fire) begin
            status_q <= '{
                cycles: done_i.cycles,
                tag: desc_q.tag,
                index: done_index,
                code: done_code
            };
            res_beat_q <= '0;
            state_q <= with_result ? RING_RES_REQ : RING_STAT_REQ;
          end
        end

        // The context is idle once its done is taken, so the ring handles a
        // later abort itself: it clears the result, cuts the beats and writes
        // ABORTED.
        RING_RES_REQ: begin
          if (wr_req_ready_i) begin
            state_q <= RING_RES_DATA;
          end else if (abort) begin
            state_q <= RING_STAT_REQ;
          end
          if (abort) begin
            aborted_q      <= 1'b1;
            result_clear_q <= 1'b1;
            status_q.code  <= ST_ABORTED;
            status_q.index <= '0;
          end
        end

        RING_RES_DATA: begin
          if (wr_take_i) begin
            res_beat_q <= res_beat_q + 1'b1;
          end
          if (wr_done_i || abort) begin
            result_clear_q <= 1'b1;
          end
          if (abort) begin
            aborted_q      <= 1'b1;
            status_q.code  <= ST_ABORTED;
            status_q.index <= '0;
          end
          if (wr_rsp_valid_i) begin
            if (!wr_rsp_ok && !aborted_q && !abort) begin
              status_q.code  <= ST_BUS_ERR;
              status_q.index <= '0;
            end
            state_q <= RING_STAT_REQ;
          end
        end

        RING_STAT_REQ: begin
          if (wr_req_ready_i) begin
            commit_q <= job_q;
            state_q  <= RING_STAT_RSP;
          end else if (abort) begin
            if (job_q) begin
              aborted_q      <= 1'b1;
              status_q.code  <= ST_ABORTED;
              status_q.index <= '0;
            end else begin
              state_q <= RING_IDLE;
            end
          end
        end

        RING_STAT_RSP: begin
          if (wr_rsp_valid_i) begin
            if (wr_rsp_ok) begin
              cons_q        <= cons_q + 1'b1;
              last_cycles_q <= status_q.cycles;
              done_pulse_q  <= 1'b1;
              error_pulse_q <= (status_q.code == ST_FAULT);
            end else begin
              halted_q      <= 1'b1;
              err_code_q    <= ST_BUS_ERR;
              err_idx_q     <= cons_q;
              error_pulse_q <= 1'b1;
            end
            job_q     <= 1'b0;
            aborted_q <= 1'b0;
            status_q  <= '0;
            state_q   <= RING_IDLE;
          end
        end

        // An illegal state halts the ring with FAULT and writes nothing. A job
        // still in the context is aborted and its done is taken and dropped,
        // so CONS stays and the descriptor runs again after a restart.
        default: begin
          halted_q       <= 1'b1;
          err_code_q     <= ST_FAULT;
          err_idx_q      <= cons_q;
          error_pulse_q  <= 1'b1;
          result_clear_q <= 1'b1;
          job_q          <= 1'b0;
          status_q       <= '0;
          res_beat_q     <= '0;
          if (ctx_job_q) begin
            aborted_q <= 1'b1;
            abort_q   <= 1'b1;
            discard_q <= 1'b1;
            state_q   <= RING_JOB;
          end else begin
            aborted_q <= 1'b0;
            discard_q <= 1'b0;
            state_q   <= RING_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign desc_valid_o   = (state_q == RING_OFFER);
  assign desc_o         = desc_q;
  assign abort_o        = abort_q;
  assign commit_o       = commit_q;
  assign late_abort_o   = late_abort_q;
  assign result_clear_o = result_clear_q;
  assign fault_o        = fault_q;
  assign rd_drop_o      = dropping;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
    end else begin
      fault_q <= state_illegal;
    end
  end

  always_comb begin
    sts_o = '0;
    sts_o.cons_idx = cons_q;
    sts_o.busy = busy;
    sts_o.halted = halted_q;
    sts_o.err_code = err_code_q;
    sts_o.err_idx = err_idx_q;
    sts_o.last_cycles = last_cycles_q;
    sts_o.done_pulse = done_pulse_q;
    sts_o.error_pulse = error_pulse_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The assertions sample the reset that the flops use asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_illegal_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_illegal |=> fault_o && sts_o.halted);

  a_discard_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      discard_q |-> (state_q == RING_JOB) && aborted_q && ctx_job_q);

  // Fetches start on a frame boundary with nothing in flight
  a_fetch_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == RING_IDLE) ##1 (state_q == RING_DESC_REQ) |->
      ($past(
      phase_i
  ) == '0) && ($past(
      rd_count_i
  ) == '0) && ($past(
      wr_count_i
  ) == '0));

  // Offer held until taken, aborted or dropped by an illegal state
  a_offer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i && !abort |=> state_illegal || desc_valid_o && $stable(
      desc_o
  ));

  // Requests held until granted, aborted or dropped by an illegal state
  a_rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i && !abort && !done_fire |=>
      state_illegal || rd_req_valid_o && $stable(
      rd_req_addr_o
  ) && $stable(
      rd_req_len_o
  ));
  a_wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i && !abort |=>
      state_illegal || wr_req_valid_o && $stable(
      wr_req_addr_o
  ) && $stable(
      wr_req_len_o
  ));

  // Requests stay inside one 4 KiB page
  a_rd_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o |-> ({1'b0, rd_req_addr_o[11:3]} + {2'b0, rd_req_len_o} < 10'd512));
  a_wr_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o |-> ({1'b0, wr_req_addr_o[11:3]} + {2'b0, wr_req_len_o} < 10'd512));

  // Context handshakes
  a_abort_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |-> !done_ready_o);
  a_abort_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_o |-> (state_q == RING_JOB));
  a_commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o |=> !commit_o);
  a_commit_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o |-> (state_q == RING_STAT_RSP));
  a_late_abort_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_abort_o |-> aborted_q && !commit_o);
  // Only a rejected base of a batch names an index
  a_status_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (status_q.index != '0) |-> (status_q.code == ST_INVALID) && (desc_q.mode == MODE_BATCH));

  a_opnd_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) opnd_o.valid |-> !aborted_q);

  // Beats after an abort carry nothing
  a_cut_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_take_i && aborted_q && (state_q == RING_RES_DATA) |-> (wr_strb_o == '0) && (wr_data_o == '0));

  // Consumer index moves by one after an acknowledged status, or by a write
  a_cons_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cons_q != $past(
      cons_q
  )) |-> (cons_q == $past(
      cons_q
  ) + 16'd1) && $past(
      state_q == RING_STAT_RSP
  ) || $past(
      cons_load
  ));

  // Consumer index writes
  a_cons_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cons_load |-> (state_q == RING_IDLE) && !fetch_start && (rd_count_i == '0) &&
      (wr_count_i == '0) && !dropping);
  a_cons_load_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cons_load |=> (cons_q[15:8] == ($past(
      cfg_i.cons_strb[1]
  ) ? $past(
      cfg_i.cons_value[15:8]
  ) : $past(
      cons_q[15:8]
  ))) && (cons_q[7:0] == ($past(
      cfg_i.cons_strb[0]
  ) ? $past(
      cfg_i.cons_value[7:0]
  ) : $past(
      cons_q[7:0]
  ))));
  a_cons_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i.cons_write && (cfg_i.run || busy) |=> (cons_q == $past(
      cons_q
  )) || (cons_q == $past(
      cons_q
  ) + 16'd1));
  a_cons_keeps_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cons_load && !abort |=> $stable(
      halted_q
  ) && $stable(
      err_code_q
  ) && $stable(
      err_idx_q
  ));

  // A stopped idle ring stays idle, so a CONS write after busy reads 0 is taken
  a_stopped_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cfg_i.run && !busy |=> !busy || state_illegal);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
