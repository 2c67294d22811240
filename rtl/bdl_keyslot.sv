// ============================================================================
// bdl_keyslot.sv : write-only key slots with valid bits
// ============================================================================

module bdl_keyslot
  import bdl_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  bdl_key_wr_t                       key_wr_i,
    input  logic         [ NUM_KEYS-1:0]      clear_i,
    input  logic                              clear_all_i,
    output logic         [ NUM_KEYS-1:0]      valid_o,
    input  logic         [NUM_CTX*2-1:0][2:0] rd_slot_i,
    output key_t         [NUM_CTX*2-1:0]      rd_data_o,
    output logic         [NUM_CTX*2-1:0]      rd_valid_o,
    // HASH destinations
    input  bdl_key_res_t [  NUM_CTX-1:0]      res_i,
    output logic         [  NUM_CTX-1:0]      res_busy_o,
    input  logic         [  NUM_CTX-1:0]      res_end_i,
    input  logic         [  NUM_CTX-1:0]      res_write_i,
    input  key_t         [  NUM_CTX-1:0]      res_digest_i,
    input  logic         [  NUM_CTX-1:0]      res_commit_i,
    input  logic         [  NUM_CTX-1:0]      res_abort_i,
    output logic         [  NUM_CTX-1:0]      res_intact_o,
    output logic         [  NUM_CTX-1:0]      res_written_o,
    output logic         [  NUM_CTX-1:0]      res_fault_o
);

  localparam int unsigned KeyWords = KEY_W / 32;
  localparam int unsigned ReadPorts = NUM_CTX * 2;
  localparam logic [3:0] LastWord = 4'(KeyWords - 1);
  localparam int unsigned ResStateW = 4;

  typedef logic [KeyWords-1:0] word_mask_t;
  typedef logic [NUM_KEYS-1:0] slot_mask_t;

  // Even-weight codes, so any single flipped bit lands on an illegal state
  typedef enum logic [ResStateW-1:0] {
    RES_FREE    = 4'b0000,
    RES_INTACT  = 4'b0011,
    RES_CANCEL  = 4'b0101,
    RES_WRITTEN = 4'b0110
  } res_state_e;

  // The slot fields carry even parity, and a free record holds zeros
  typedef struct packed {
    logic [ResStateW-1:0] state;
    logic [2:0]           dest;
    logic                 prefix_en;
    logic [2:0]           prefix;
    logic                 parity;
  } res_rec_t;

  key_t       [NUM_KEYS-1:0] key_q;
  word_mask_t [NUM_KEYS-1:0] written_q;
  logic       [NUM_KEYS-1:0] valid_q;
  res_rec_t   [ NUM_CTX-1:0] res_q;
  logic       [ NUM_CTX-1:0] res_written_q;
  logic       [ NUM_CTX-1:0] res_fault_q;

  // --------------------------------------------------------------------------
  // Host events per slot
  // --------------------------------------------------------------------------
  slot_mask_t                host_hit;
  slot_mask_t                wipe;

  for (genvar slot = 0; slot < NUM_KEYS; slot++) begin : g_event
    assign host_hit[slot] = key_wr_i.valid && (key_wr_i.slot == 3'(slot));
    assign wipe[slot]     = clear_i[slot] || clear_all_i;
  end

  // A host word to the destination, a clear of the destination or of the
  // prefix slot, or the alarm
  function automatic logic cancels(input logic [2:0] dest, input logic prefix_en,
                                   input logic [2:0] prefix, input slot_mask_t hit,
                                   input slot_mask_t wiped, input slot_mask_t cleared);
    return hit[dest] || wiped[dest] || (prefix_en && cleared[prefix]);
  endfunction

  // --------------------------------------------------------------------------
  // Reservations
  // --------------------------------------------------------------------------
  logic       [ NUM_CTX-1:0] res_illegal;
  logic       [ NUM_CTX-1:0] res_held;
  logic       [ NUM_CTX-1:0] grant;
  logic       [ NUM_CTX-1:0] start_cancel;
  logic       [ NUM_CTX-1:0] run_cancel;
  logic       [ NUM_CTX-1:0] write_ok;
  logic       [ NUM_CTX-1:0] digest_lost;
  logic       [ NUM_CTX-1:0] undo;
  slot_mask_t                restart;
  slot_mask_t                put;
  key_t       [NUM_KEYS-1:0] put_data;

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_res_decode
    localparam int unsigned Other = 1 - ctx;

    always_comb begin
      // Plain case so that synthesis keeps the default branch for illegal codes
      case (res_q[ctx].state)
        RES_FREE: begin
          res_illegal[ctx] = ({res_q[ctx].dest, res_q[ctx].prefix_en, res_q[ctx].prefix,
                               res_q[ctx].parity} != '0);
        end
        RES_INTACT, RES_CANCEL, RES_WRITTEN: begin
          res_illegal[ctx] = ^{res_q[ctx].dest, res_q[ctx].prefix_en, res_q[ctx].prefix,
                               res_q[ctx].parity};
        end
        default: begin
          res_illegal[ctx] = 1'b1;
        end
      endcase
    end

    assign res_held[ctx] = !res_illegal[ctx] &&
        ((res_q[ctx].state == RES_INTACT) || (res_q[ctx].state == RES_CANCEL));

    // Context 0 wins a destination that both ask for in one cycle
    if (ctx == 0) begin : g_first
      assign res_busy_o[ctx] = res_i[ctx].valid && res_held[Other] &&
          (res_q[Other].dest == res_i[ctx].dest);
    end else begin : g_second
      assign res_busy_o[ctx] = res_i[ctx].valid &&
          ((res_held[Other] && (res_q[Other].dest == res_i[ctx].dest)) ||
           (res_i[Other].valid && (res_i[Other].dest == res_i[ctx].dest)));
    end

    assign grant[ctx] = res_i[ctx].valid && !res_busy_o[ctx];
    assign start_cancel[ctx] = cancels(
        res_i[ctx].dest, res_i[ctx].prefix_en, res_i[ctx].prefix, host_hit, wipe, clear_i
    );
    assign run_cancel[ctx] = cancels(
        res_q[ctx].dest, res_q[ctx].prefix_en, res_q[ctx].prefix, host_hit, wipe, clear_i
    );

    // The digest goes in only on a reservation that nothing has cancelled,
    // up to and including the completion cycle
    assign write_ok[ctx] = res_write_i[ctx] && !res_illegal[ctx] &&
        (res_q[ctx].state == RES_INTACT) && !run_cancel[ctx];

    // A written digest is taken back by a late abort only while the slot
    // still holds it: no host event and no new reservation since
    assign digest_lost[ctx] = host_hit[res_q[ctx].dest] || wipe[res_q[ctx].dest] ||
        (grant[Other] && (res_i[Other].dest == res_q[ctx].dest));
    assign undo[ctx] = !res_illegal[ctx] && (res_q[ctx].state == RES_WRITTEN) &&
        (res_end_i[ctx] || res_abort_i[ctx]) && !digest_lost[ctx];
  end

  always_comb begin
    restart  = '0;
    put      = '0;
    put_data = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (grant[ctx]) begin
        restart[res_i[ctx].dest] = 1'b1;
      end
      if (undo[ctx]) begin
        restart[res_q[ctx].dest] = 1'b1;
      end
      if (write_ok[ctx]) begin
        put[res_q[ctx].dest]      = 1'b1;
        put_data[res_q[ctx].dest] = res_digest_i[ctx];
      end
    end
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_res
    res_rec_t res_d;

    always_comb begin
      res_d = res_q[ctx];
      if (res_illegal[ctx]) begin
        res_d = '0;
      end else if (grant[ctx]) begin
        res_d.state     = start_cancel[ctx] ? RES_CANCEL : RES_INTACT;
        res_d.dest      = res_i[ctx].dest;
        res_d.prefix_en = res_i[ctx].prefix_en;
        res_d.prefix    = res_i[ctx].prefix_en ? res_i[ctx].prefix : 3'd0;
        res_d.parity    = ^{res_d.dest, res_d.prefix_en, res_d.prefix};
      end else begin
        unique case (res_q[ctx].state)
          RES_INTACT: begin
            if (write_ok[ctx]) begin
              res_d.state = RES_WRITTEN;
            end else if (res_write_i[ctx] || res_end_i[ctx]) begin
              res_d = '0;
            end else if (run_cancel[ctx]) begin
              res_d.state = RES_CANCEL;
            end
          end
          RES_CANCEL: begin
            if (res_write_i[ctx] || res_end_i[ctx]) begin
              res_d = '0;
            end
          end
          RES_WRITTEN: begin
            if (res_end_i[ctx] || res_abort_i[ctx] || res_commit_i[ctx] || digest_lost[ctx]) begin
              res_d = '0;
            end
          end
          default: begin
          end
        endcase
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        res_q[ctx]         <= '0;
        res_written_q[ctx] <= 1'b0;
        res_fault_q[ctx]   <= 1'b0;
      end else begin
        res_q[ctx]         <= res_d;
        res_written_q[ctx] <= write_ok[ctx];
        res_fault_q[ctx]   <= res_illegal[ctx];
      end
    end

    assign res_intact_o[ctx] = !res_illegal[ctx] && (res_q[ctx].state == RES_INTACT);
  end

  assign res_written_o = res_written_q;
  assign res_fault_o   = res_fault_q;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  for (genvar slot = 0; slot < NUM_KEYS; slot++) begin : g_slot
    key_t       base_key;
    key_t       host_key;
    word_mask_t base_written;
    word_mask_t word_bit;
    word_mask_t written_next;
    logic       complete;

    // A reservation start or a digest taken back clears the slot first, and
    // a host word of the same cycle is written on the cleared slot
    assign base_key     = restart[slot] ? '0 : key_q[slot];
    assign base_written = restart[slot] ? '0 : written_q[slot];
    assign word_bit     = word_mask_t'(1) << key_wr_i.word;
    assign written_next = (key_wr_i.word == '0) ? word_bit : (base_written | word_bit);
    assign complete     = (key_wr_i.word == LastWord) && (written_next == '1);

    always_comb begin
      host_key                       = base_key;
      host_key[32*key_wr_i.word+:32] = key_wr_i.data;
    end

    // Clears win over a write in the same cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        key_q[slot]     <= '0;
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b0;
      end else if (wipe[slot]) begin
        key_q[slot]     <= '0;
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b0;
      end else if (host_hit[slot]) begin
        // Any write that does not complete a key leaves the slot invalid, and
        // a completed key restarts the mask, so a later partial rewrite can
        // never be taken for a whole key.
        key_q[slot]     <= host_key;
        valid_q[slot]   <= complete;
        written_q[slot] <= complete ? '0 : written_next;
      end else if (restart[slot]) begin
        key_q[slot]     <= '0;
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b0;
      end else if (put[slot]) begin
        key_q[slot]     <= put_data[slot];
        written_q[slot] <= '0;
        valid_q[slot]   <= 1'b1;
      end
    end
  end

  assign valid_o = valid_q;

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // The selects come from the descriptor in the cycle a context takes it and
  // are registered here, so the reads start at registers of this unit and
  // name the job's slots in its start cycle. The key and valid bit are still
  // those of that cycle, so a copy in the cycle of a word-0 write, a
  // reservation start or a digest write sees the old key and valid bit.
  logic [ReadPorts-1:0][2:0] rd_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
    end else begin
      rd_slot_q <= rd_slot_i;
    end
  end

  for (genvar port = 0; port < ReadPorts; port++) begin : g_read
    assign rd_data_o[port]  = key_q[rd_slot_q[port]];
    assign rd_valid_o[port] = valid_q[rd_slot_q[port]];
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Lint takes the reset in disable iff for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar slot = 0; slot < NUM_KEYS; slot++) begin : g_assert
    a_valid_restarts_mask :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      valid_q[slot] |-> written_q[slot] == '0
    );

    a_cleared_slot_is_zero :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      clear_i[slot] || clear_all_i |=> !valid_q[slot] && key_q[slot] == '0
    );

    // A digest goes into a slot that nothing else touches in that cycle
    a_put_alone :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      put[slot] |-> !host_hit[slot] && !wipe[slot] && !restart[slot]
    );
  end

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_assert_res
    // An intact reservation holds a cleared slot
    a_intact_cleared :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      res_intact_o[ctx] |-> !valid_q[res_q[ctx].dest] && key_q[res_q[ctx].dest] == '0
    );

    a_start_clears :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      grant[ctx] && !host_hit[res_i[ctx].dest] |=> !valid_q[$past(
        res_i[ctx].dest
    )] && key_q[$past(
        res_i[ctx].dest
    )] == '0);

    a_written_valid :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      res_written_o[ctx] |-> valid_q[res_q[ctx].dest] && written_q[res_q[ctx].dest] == '0
    );

    a_write_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) res_write_i[ctx] |=> !res_write_i[ctx]);

    a_illegal_faults :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      res_illegal[ctx] |=> res_fault_o[ctx]
    );

    a_request_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) res_i[ctx].valid |-> !$isunknown(
        {res_i[ctx].dest, res_i[ctx].prefix_en, res_i[ctx].prefix}
    ));
  end

  // One destination, one holder
  a_one_holder :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    res_held[0] && res_held[1] |-> res_q[0].dest != res_q[1].dest
  );

  a_tie_first :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    res_i[0].valid && res_i[1].valid && (res_i[0].dest == res_i[1].dest) && !res_busy_o[0]
    |-> res_busy_o[1]
  );

  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_wr_i.valid |-> !$isunknown(
      {key_wr_i.slot, key_wr_i.word}
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
