// ============================================================================
// bdl_key_res_chk.sv : HASH key-slot reservations
// ============================================================================

// The checker keeps its own record of each context's reservation, taken from
// the grants, the host events and the ends it sees, and compares the key
// slots' digest writes and records with it. A reservation is held from its
// grant to the digest write cycle or the end, and a cancel event marks it
// until the next grant.
module bdl_key_res_chk
  import bdl_pkg::*;
#(
    localparam int unsigned RecW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // Host events
    input logic                host_valid_i,
    input logic [         2:0] host_slot_i,
    input logic [NUM_KEYS-1:0] clear_i,
    input logic                alarm_i,

    // Contexts
    input bdl_key_res_t [NUM_CTX-1:0] res_i,
    input logic         [NUM_CTX-1:0] busy_i,
    input logic         [NUM_CTX-1:0] end_i,
    input logic         [NUM_CTX-1:0] write_i,
    input key_t         [NUM_CTX-1:0] digest_i,
    input logic         [NUM_CTX-1:0] intact_i,
    input logic         [NUM_CTX-1:0] fault_i,

    // Records and digest writes of the key slots
    input logic [ NUM_CTX-1:0][RecW-1:0] rec_i,
    input logic [ NUM_CTX-1:0]           put_ctx_i,
    input logic [NUM_KEYS-1:0]           put_i,
    input key_t [NUM_KEYS-1:0]           put_data_i,

    // Slots and read ports
    input key_t [ NUM_KEYS-1:0]      key_i,
    input logic [ NUM_KEYS-1:0]      valid_i,
    input logic [NUM_CTX*2-1:0][2:0] rd_slot_i,
    input key_t [NUM_CTX*2-1:0]      rd_data_i,
    input logic [NUM_CTX*2-1:0]      rd_valid_i
);

  // Record fields and state codes of bdl_keyslot
  localparam logic [3:0] StateFree = 4'b0000;
  localparam logic [3:0] StateIntact = 4'b0011;
  localparam logic [3:0] StateCancel = 4'b0101;
  localparam logic [3:0] StateWritten = 4'b0110;

  typedef struct packed {
    logic [3:0] state;
    logic [2:0] dest;
    logic       prefix_en;
    logic [2:0] prefix;
    logic       parity;
  } rec_t;

  rec_t [NUM_CTX-1:0]      rec;
  logic [NUM_CTX-1:0][7:0] fields;
  logic [NUM_CTX-1:0]      enc_legal;
  logic [NUM_CTX-1:0]      rec_held;

  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      rec[ctx] = rec_t'(rec_i[ctx]);
      fields[ctx] = {rec[ctx].dest, rec[ctx].prefix_en, rec[ctx].prefix, rec[ctx].parity};
      case (rec[ctx].state)
        StateFree: begin
          enc_legal[ctx] = (fields[ctx] == '0);
        end
        StateIntact, StateCancel, StateWritten: begin
          enc_legal[ctx] = !(^fields[ctx]);
        end
        default: begin
          enc_legal[ctx] = 1'b0;
        end
      endcase
      rec_held[ctx] = enc_legal[ctx] &&
          ((rec[ctx].state == StateIntact) || (rec[ctx].state == StateCancel));
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  logic [NUM_KEYS-1:0]      hit;
  logic [NUM_KEYS-1:0]      wiped;
  logic [ NUM_CTX-1:0]      grant;
  logic [ NUM_CTX-1:0]      start_cancel;
  logic [ NUM_CTX-1:0]      run_cancel;

  // Checker's reservations
  logic [ NUM_CTX-1:0]      held_q;
  logic [ NUM_CTX-1:0]      cancel_q;
  logic [ NUM_CTX-1:0][2:0] dest_q;
  logic [ NUM_CTX-1:0]      prefix_en_q;
  logic [ NUM_CTX-1:0][2:0] prefix_q;
  logic [ NUM_CTX-1:0]      illegal_q;

  always_comb begin
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      hit[slot]   = host_valid_i && (host_slot_i == 3'(slot));
      wiped[slot] = clear_i[slot] || alarm_i;
    end
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      grant[ctx] = res_i[ctx].valid && !busy_i[ctx];
      start_cancel[ctx] = hit[res_i[ctx].dest] || wiped[res_i[ctx].dest] ||
          (res_i[ctx].prefix_en && clear_i[res_i[ctx].prefix]);
      run_cancel[ctx] = held_q[ctx] && (hit[dest_q[ctx]] || wiped[dest_q[ctx]] ||
          (prefix_en_q[ctx] && clear_i[prefix_q[ctx]]));
    end
  end

  // --------------------------------------------------------------------------
  // Reservation of each context
  // --------------------------------------------------------------------------
  // An illegal record, which no run from reset holds, drops the reservation
  // as the key slots do.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q      <= '0;
      cancel_q    <= '0;
      dest_q      <= '0;
      prefix_en_q <= '0;
      prefix_q    <= '0;
      illegal_q   <= '0;
    end else begin
      illegal_q <= ~enc_legal;
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (!enc_legal[ctx]) begin
          held_q[ctx]   <= 1'b0;
          cancel_q[ctx] <= 1'b0;
        end else if (grant[ctx]) begin
          held_q[ctx]      <= 1'b1;
          cancel_q[ctx]    <= start_cancel[ctx];
          dest_q[ctx]      <= res_i[ctx].dest;
          prefix_en_q[ctx] <= res_i[ctx].prefix_en;
          prefix_q[ctx]    <= res_i[ctx].prefix;
        end else begin
          if (write_i[ctx] || end_i[ctx]) begin
            held_q[ctx] <= 1'b0;
          end
          if (run_cancel[ctx]) begin
            cancel_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read selects of the cycle before
  // --------------------------------------------------------------------------
  logic [NUM_CTX*2-1:0][2:0] sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else begin
      sel_q <= rd_slot_i;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  logic                 one_holder;
  logic [NUM_CTX*2-1:0] read_now;
  logic [  NUM_CTX-1:0] no_cancel_write;
  logic [  NUM_CTX-1:0] write_intact;
  logic [  NUM_CTX-1:0] intact_write;
  logic [ NUM_KEYS-1:0] put_source;
  logic [  NUM_CTX-1:0] enc_fault;
  logic [  NUM_CTX-1:0] inv_rec;

  always_comb begin
    one_holder = !(rec_held[0] && rec_held[1] && (rec[0].dest == rec[1].dest)) &&
        !(held_q[0] && held_q[1] && (dest_q[0] == dest_q[1]));

    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      no_cancel_write[ctx] = !((cancel_q[ctx] || run_cancel[ctx]) && put_ctx_i[ctx]);

      write_intact[ctx] = !put_ctx_i[ctx] || (held_q[ctx] && !cancel_q[ctx] && !run_cancel[ctx] &&
          write_i[ctx] && put_i[dest_q[ctx]] && (put_data_i[dest_q[ctx]] == digest_i[ctx]));

      intact_write[ctx] = !(held_q[ctx] && !cancel_q[ctx] && !run_cancel[ctx] && write_i[ctx]) ||
          put_ctx_i[ctx];

      enc_fault[ctx] = (fault_i[ctx] == illegal_q[ctx]);

      // The key slots' record follows the checker's while it is legal
      inv_rec[ctx] = !enc_legal[ctx] || ((rec_held[ctx] == held_q[ctx]) &&
          (intact_i[ctx] == (held_q[ctx] && !cancel_q[ctx])) &&
          (!held_q[ctx] || ((rec[ctx].state == StateCancel) == cancel_q[ctx]) &&
           (rec[ctx].dest == dest_q[ctx]) && (rec[ctx].prefix_en == prefix_en_q[ctx]) &&
           (!prefix_en_q[ctx] || (rec[ctx].prefix == prefix_q[ctx]))));
    end

    // A read returns the slot of the select before, as it is in this cycle
    for (int port = 0; port < NUM_CTX * 2; port++) begin
      read_now[port] = (rd_valid_i[port] == valid_i[sel_q[port]]) &&
          (rd_data_i[port] == key_i[sel_q[port]]);
    end

    // A digest reaches a slot only from a context that writes into it
    for (int slot = 0; slot < NUM_KEYS; slot++) begin
      put_source[slot] = !put_i[slot];
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (put_ctx_i[ctx] && (dest_q[ctx] == 3'(slot))) begin
          put_source[slot] = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (one_holder);
      assert (no_cancel_write == '1);
      assert (write_intact == '1);
      assert (intact_write == '1);
      assert (put_source == '1);
      assert (enc_fault == '1);
      assert (enc_legal == '1);
      assert (inv_rec == '1);
      assert (read_now == '1);
    end
  end
`else
  /* verilator lint_off SYNCASYNCNET */
  one_holder_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_holder);
  no_cancel_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) no_cancel_write == '1);
  write_intact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_intact == '1);
  intact_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intact_write == '1);
  put_source_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) put_source == '1);
  enc_fault_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enc_fault == '1);
  inv_rec_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_rec == '1);
  read_now_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_now == '1);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
