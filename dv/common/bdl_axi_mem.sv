// ============================================================================
// bdl_axi_mem.sv : AXI4 memory model for testbenches
// ============================================================================
//
// Testbench tasks
//   write_byte(addr, data)                  store one byte
//   read_byte(addr, data)                   load one byte, 0 if never written
//   write_word(addr, data)                  store 8 bytes, little-endian
//   read_word(addr, data)                   load 8 bytes, little-endian
//   clear_memory()                          forget every byte
//   set_seed(seed)                          reseed the stall generator
//   set_stalls(ar, aw, w, r, b)             stall chance per channel, percent
//   set_holds(ar, aw, w, r, b)              hold a channel idle while 1
//   set_latency(cycles)                     take the first beat of a read
//                                           burst no earlier than cycles
//                                           edges after its AR handshake
//   set_write_latency(cycles)               take the response of a write
//                                           burst no earlier than cycles
//                                           edges after its last W beat
//   add_error(write, lo, hi, resp, sticky)  answer resp for bursts touching
//                                           bytes lo..hi (one-shot unless
//                                           sticky)
//   clear_errors()                          drop every error window
//   clear_stats()                           reset the peak read count
//   get_stats(reads, peak, violations)      reads in flight, their peak,
//                                           protocol violations seen
//   get_read_count(addr, count)             R beats taken from the 8-byte
//                                           word at addr since the start
//
// Read bursts of one ID return in order, and beats of different IDs are
// interleaved at random. A burst that touches an error window gets the error
// response on every beat (data zero) or as its write response (nothing
// written). Reset empties the channel queues and keeps the memory, the error
// windows and the settings.

module bdl_axi_mem #(
    parameter type         axi_req_t = bdl_pkg::bdl_axi_req_t,
    parameter type         axi_rsp_t = bdl_pkg::bdl_axi_rsp_t,
    parameter int unsigned NumIds    = 16
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Storage and settings
  // --------------------------------------------------------------------------
  typedef struct {
    logic [63:0] addr;
    int unsigned len;
    int unsigned beat;
    logic [1:0]  resp;
    longint unsigned due;
  } burst_t;

  typedef struct {
    bit          write;
    logic [63:0] lo;
    logic [63:0] hi;
    logic [1:0]  resp;
    bit          sticky;
  } window_t;

  typedef struct {
    axi_id_t         id;
    logic [1:0]      resp;
    longint unsigned due;
  } bresp_t;

  logic        [7:0] mem            [logic    [63:0]];
  burst_t            rd_q           [NumIds]          [$];
  burst_t            wr_q           [     $];
  axi_id_t           wr_id_q        [     $];
  bresp_t            b_q            [NumIds]          [$];
  window_t           windows        [     $];
  int unsigned       read_counts    [logic    [63:0]];

  int unsigned       stall_ar = 0;
  int unsigned       stall_aw = 0;
  int unsigned       stall_w = 0;
  int unsigned       stall_r = 0;
  int unsigned       stall_b = 0;
  bit                hold_ar = 1'b0;
  bit                hold_aw = 1'b0;
  bit                hold_w = 1'b0;
  bit                hold_r = 1'b0;
  bit                hold_b = 1'b0;
  bit                reseed = 1'b0;
  int unsigned       seed_value = 0;
  int unsigned       read_latency = 0;
  int unsigned       write_latency = 0;
  longint unsigned   edges = 0;
  int unsigned       reads_out = 0;
  int unsigned       reads_peak = 0;
  int unsigned       violations = 0;

  // --------------------------------------------------------------------------
  // Testbench tasks
  // --------------------------------------------------------------------------
  task automatic write_byte(input logic [63:0] addr, input logic [7:0] data);
    mem[addr] = data;
  endtask

  task automatic read_byte(input logic [63:0] addr, output logic [7:0] data);
    data = mem.exists(addr) ? mem[addr] : 8'h00;
  endtask

  task automatic write_word(input logic [63:0] addr, input logic [63:0] data);
    for (int i = 0; i < 8; i++) mem[addr+64'(i)] = data[8*i+:8];
  endtask

  task automatic read_word(input logic [63:0] addr, output logic [63:0] data);
    for (int i = 0; i < 8; i++) begin
      data[8*i+:8] = mem.exists(addr + 64'(i)) ? mem[addr+64'(i)] : 8'h00;
    end
  endtask

  task automatic clear_memory();
    mem.delete();
  endtask

  task automatic set_seed(input int unsigned seed);
    seed_value = seed;
    reseed     = 1'b1;
  endtask

  task automatic set_stalls(input int unsigned ar, input int unsigned aw, input int unsigned w,
                            input int unsigned r, input int unsigned b);
    stall_ar = ar;
    stall_aw = aw;
    stall_w  = w;
    stall_r  = r;
    stall_b  = b;
  endtask

  task automatic set_holds(input bit ar, input bit aw, input bit w, input bit r, input bit b);
    hold_ar = ar;
    hold_aw = aw;
    hold_w  = w;
    hold_r  = r;
    hold_b  = b;
  endtask

  task automatic set_latency(input int unsigned cycles);
    read_latency = cycles;
  endtask

  task automatic set_write_latency(input int unsigned cycles);
    write_latency = cycles;
  endtask

  task automatic add_error(input bit write, input logic [63:0] lo, input logic [63:0] hi,
                           input logic [1:0] resp, input bit sticky);
    window_t window;
    window.write  = write;
    window.lo     = lo;
    window.hi     = hi;
    window.resp   = resp;
    window.sticky = sticky;
    windows.push_back(window);
  endtask

  task automatic clear_errors();
    windows.delete();
  endtask

  task automatic clear_stats();
    reads_peak = reads_out;
  endtask

  task automatic get_read_count(input logic [63:0] addr, output int unsigned count);
    count = read_counts.exists({addr[63:3], 3'd0}) ? read_counts[{addr[63:3], 3'd0}] : 0;
  endtask

  task automatic get_stats(output int unsigned reads, output int unsigned peak,
                           output int unsigned errors);
    reads  = reads_out;
    peak   = reads_peak;
    errors = violations;
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit pass(input int unsigned stall);
    return $urandom_range(99) >= stall;
  endfunction

  // Response of a burst; a matching one-shot window is used up
  function automatic logic [1:0] burst_resp(input bit write, input logic [63:0] addr,
                                            input int unsigned len);
    logic [63:0] last;
    last = addr + 64'((len + 1) * 8) - 64'd1;
    for (int i = 0; i < windows.size(); i++) begin
      if ((windows[i].write == write) && (addr <= windows[i].hi) && (last >= windows[i].lo)) begin
        burst_resp = windows[i].resp;
        if (!windows[i].sticky) windows.delete(i);
        return burst_resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic void check_ax(input bdl_axi_ax_t ax, input string channel);
    if ((ax.size != 3'd3) || (ax.burst != AXI_BURST_INCR) || (ax.addr[2:0] != 3'd0) ||
        ((ax.addr[11:0] + 64'((ax.len + 1) * 8)) > 64'd4096)) begin
      violations++;
      $display("bdl_axi_mem: bad %s burst addr %h len %0d size %0d burst %0d", channel, ax.addr,
               ax.len, ax.size, ax.burst);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel outputs
  // --------------------------------------------------------------------------
  logic           ar_ready_q;
  logic           aw_ready_q;
  logic           w_ready_q;
  logic           r_valid_q;
  axi_id_t        r_id_q;
  logic    [63:0] r_data_q;
  logic    [ 1:0] r_resp_q;
  logic           r_last_q;
  logic           b_valid_q;
  axi_id_t        b_id_q;
  logic    [ 1:0] b_resp_q;

  always_comb begin
    axi_rsp_o          = '0;
    axi_rsp_o.ar_ready = ar_ready_q;
    axi_rsp_o.aw_ready = aw_ready_q;
    axi_rsp_o.w_ready  = w_ready_q;
    axi_rsp_o.r_valid  = r_valid_q;
    axi_rsp_o.r_id     = r_id_q;
    axi_rsp_o.r_data   = r_data_q;
    axi_rsp_o.r_resp   = r_resp_q;
    axi_rsp_o.r_last   = r_last_q;
    axi_rsp_o.b_valid  = b_valid_q;
    axi_rsp_o.b_id     = b_id_q;
    axi_rsp_o.b_resp   = b_resp_q;
  end

  // ==========================================================================
  // Channel processes
  // ==========================================================================
  // Handshakes are taken on the values before the edge, and every output is
  // updated with a nonblocking assignment to stay clear of the design's flops.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        rd_q[id].delete();
        b_q[id].delete();
      end
      wr_q.delete();
      wr_id_q.delete();
      reads_out = 0;
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
      r_valid_q  <= 1'b0;
      r_id_q     <= '0;
      r_data_q   <= '0;
      r_resp_q   <= '0;
      r_last_q   <= 1'b0;
      b_valid_q  <= 1'b0;
      b_id_q     <= '0;
      b_resp_q   <= '0;
    end else begin
      if (reseed) begin
        void'($urandom(seed_value));
        reseed = 1'b0;
      end
      edges++;
      step_read();
      step_write();
    end
  end

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  task automatic step_read();
    bit                 r_busy;
    burst_t             burst;
    int unsigned        ids       [$];
    int unsigned        id;
    logic        [63:0] beat_addr;
    logic        [63:0] data;

    // R handshake
    r_busy = r_valid_q;
    if (r_valid_q && axi_req_i.r_ready) begin
      r_busy = 1'b0;
      beat_addr = rd_q[r_id_q][0].addr + 64'(rd_q[r_id_q][0].beat * 8);
      if (read_counts.exists(beat_addr)) read_counts[beat_addr]++;
      else read_counts[beat_addr] = 1;
      rd_q[r_id_q][0].beat++;
      if (rd_q[r_id_q][0].beat > rd_q[r_id_q][0].len) begin
        void'(rd_q[r_id_q].pop_front());
        reads_out--;
      end
    end

    // AR handshake
    if (ar_ready_q && axi_req_i.ar_valid) begin
      check_ax(axi_req_i.ar, "AR");
      burst.addr = {axi_req_i.ar.addr[63:3], 3'd0};
      burst.len  = axi_req_i.ar.len;
      burst.beat = 0;
      burst.resp = burst_resp(1'b0, burst.addr, burst.len);
      // A beat offered at this edge is taken at the next one
      burst.due  = edges + longint'((read_latency > 1) ? read_latency - 1 : 0);
      rd_q[axi_req_i.ar.id].push_back(burst);
      reads_out++;
      if (reads_out > reads_peak) reads_peak = reads_out;
    end
    ar_ready_q <= !hold_ar && pass(stall_ar);

    // Next R beat from a random ID
    if (!r_busy) begin
      for (int i = 0; i < NumIds; i++) begin
        if (rd_q[i].size() != 0 && rd_q[i][0].due <= edges) ids.push_back(i);
      end
      if ((ids.size() != 0) && !hold_r && pass(stall_r)) begin
        id        = ids[$urandom_range(ids.size()-1)];
        burst     = rd_q[id][0];
        beat_addr = burst.addr + 64'(burst.beat * 8);
        read_word(beat_addr, data);
        r_valid_q <= 1'b1;
        r_id_q    <= axi_id_t'(id);
        r_data_q  <= (burst.resp == AXI_RESP_OKAY) ? data : 64'd0;
        r_resp_q  <= burst.resp;
        r_last_q  <= (burst.beat == burst.len);
      end else begin
        r_valid_q <= 1'b0;
        r_id_q    <= '0;
        r_data_q  <= '0;
        r_resp_q  <= '0;
        r_last_q  <= 1'b0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  task automatic step_write();
    bit                 b_busy;
    burst_t             burst;
    bresp_t             bresp;
    int unsigned        ids       [$];
    int unsigned        id;
    logic        [63:0] beat_addr;

    // B handshake
    b_busy = b_valid_q;
    if (b_valid_q && axi_req_i.b_ready) begin
      b_busy = 1'b0;
      void'(b_q[b_id_q].pop_front());
    end

    // W handshake, only against an accepted AW
    if (w_ready_q && axi_req_i.w_valid) begin
      if (wr_q.size() == 0) begin
        violations++;
        $display("bdl_axi_mem: W beat without AW");
      end else begin
        beat_addr = wr_q[0].addr + 64'(wr_q[0].beat * 8);
        if (wr_q[0].resp == AXI_RESP_OKAY) begin
          for (int i = 0; i < 8; i++) begin
            if (axi_req_i.w_strb[i]) mem[beat_addr+64'(i)] = axi_req_i.w_data[8*i+:8];
          end
        end
        if (axi_req_i.w_last != (wr_q[0].beat == wr_q[0].len)) begin
          violations++;
          $display("bdl_axi_mem: WLAST %0d on beat %0d of len %0d", axi_req_i.w_last, wr_q[0].beat,
                   wr_q[0].len);
        end
        wr_q[0].beat++;
        if (wr_q[0].beat > wr_q[0].len) begin
          bresp.id   = wr_id_q[0];
          bresp.resp = wr_q[0].resp;
          bresp.due  = edges + longint'((write_latency > 1) ? write_latency - 1 : 0);
          b_q[bresp.id].push_back(bresp);
          void'(wr_q.pop_front());
          void'(wr_id_q.pop_front());
        end
      end
    end

    // AW handshake
    if (aw_ready_q && axi_req_i.aw_valid) begin
      check_ax(axi_req_i.aw, "AW");
      burst.addr = {axi_req_i.aw.addr[63:3], 3'd0};
      burst.len  = axi_req_i.aw.len;
      burst.beat = 0;
      burst.resp = burst_resp(1'b1, burst.addr, burst.len);
      burst.due  = edges;
      wr_q.push_back(burst);
      wr_id_q.push_back(axi_req_i.aw.id);
    end
    aw_ready_q <= !hold_aw && pass(stall_aw);
    w_ready_q  <= (wr_q.size() != 0) && !hold_w && pass(stall_w);

    // Next B from a random ID
    if (!b_busy) begin
      for (int i = 0; i < NumIds; i++) begin
        if (b_q[i].size() != 0 && b_q[i][0].due <= edges) ids.push_back(i);
      end
      if ((ids.size() != 0) && !hold_b && pass(stall_b)) begin
        id = ids[$urandom_range(ids.size()-1)];
        b_valid_q <= 1'b1;
        b_id_q    <= axi_id_t'(id);
        b_resp_q  <= b_q[id][0].resp;
      end else begin
        b_valid_q <= 1'b0;
        b_id_q    <= '0;
        b_resp_q  <= '0;
      end
    end
  endtask

endmodule
