// ============================================================================
// tb_memop.sv : memory-op unit testbench with a behavioural RAM
// ============================================================================

module tb_memop;
  import bdl_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam bdl_cfg_t Cfg = BDL_CFG_DEFAULT;
  localparam logic CtxId = 1'b1;
  localparam int unsigned NumAccesses = 3000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned ScratchBase = Cfg.num_slots * SLOT_ROWS + (CtxId ? SCRATCH_ROWS : 0);
  localparam int unsigned BatchFirst = Cfg.num_slots * SLOT_ROWS + 2 * SCRATCH_ROWS;
  localparam int unsigned RecordRows = 26;

  typedef struct {
    bit          write;
    bit          cleanup;
    int unsigned row;
    fe_t         wdata;
    bit          half;
    int unsigned coord;
    bit          zero_after;
    fe_t         after_data;
    bit          scalar;
    int unsigned gap;
  } ram_expect_t;

  typedef struct {
    int unsigned cycle;
    bit          half;
    int unsigned coord;
    fe_t         data;
  } eb_expect_t;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic clear_i = 1'b0;
  curve_e curve_i = CURVE_ED25519;
  phase_t phase_i = '0;
  logic req_i = 1'b0;
  logic write_i = 1'b0;
  amode_e amode_i = AM_COMB;
  logic [8:0] param_i = '0;
  logic [MAX_BASES-1:0][2:0] slots_i = '0;
  logic [2:0] base_i = '0;
  base_idx_t batch_base_i = '0;
  base_idx_t record_i;
  logic [5:0] window_i = '0;
  logic [4:0] comb_idx_i = '0;
  logic [3:0] digit_i = '0;
  row_t tb_row_i;
  logic tb_quad_i;
  logic tb_start_i = 1'b0;
  logic [2:0] build_slot_i = '0;
  logic [4:0] tb_column_i = '0;
  logic [4:0] tb_table_i = '0;
  logic [5:0] tb_kind_i = '0;
  logic [1:0] tb_coord_i = '0;
  logic tb_step_i = 1'b0;
  logic [1:0] tb_action_i = '0;
  logic [5:0] tb_source_i = '0;
  logic [19:0] tb_masks_i = '0;
  logic tb_flag_i = 1'b0;
  logic tb_flag_o;
  logic tb_build_ok_o;
  logic tb_fault_o;
  fe_t wdata_i = '0;
  logic eb_cur_i = 1'b0;
  bdl_ram_req_t ram_req_o;
  bdl_ram_rsp_t ram_rsp_i = '0;
  logic eb_we_o;
  logic eb_half_o;
  logic [1:0] eb_coord_o;
  fe_t eb_data_o;
  logic ram_busy_o;
  logic eb_busy_o;
  logic fault_o;

  // The record index is formed by the engine from the batch base and imm[8:7]
  assign record_i = batch_base_i + base_idx_t'(param_i[8:7]);

  bdl_memop #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .curve_i   (curve_i),
      .phase_i   (phase_i),
      .req_i     (req_i),
      .write_i   (write_i),
      .amode_i   (amode_i),
      .param_i   (param_i[6:0]),
      .slots_i   (slots_i),
      .base_i    (base_i),
      .record_i  (record_i),
      .window_i  (window_i),
      .comb_idx_i(comb_idx_i),
      .digit_i   (digit_i),
      .tb_row_i  (tb_row_i),
      .tb_quad_i (tb_quad_i),
      .wdata_i   (wdata_i),
      .eb_cur_i  (eb_cur_i),
      .ram_req_o (ram_req_o),
      .ram_rsp_i (ram_rsp_i),
      .eb_we_o   (eb_we_o),
      .eb_half_o (eb_half_o),
      .eb_coord_o(eb_coord_o),
      .eb_data_o (eb_data_o),
      .ram_busy_o(ram_busy_o),
      .eb_busy_o (eb_busy_o),
      .fault_o   (fault_o)
  );

  bdl_tbuild #(
      .Cfg  (Cfg),
      .CtxId(CtxId)
  ) u_tbuild (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .start_i     (tb_start_i),
      .build_slot_i(build_slot_i),
      .masks_i     (tb_masks_i),
      .column_i    (tb_column_i),
      .table_i     (tb_table_i),
      .kind_i      (tb_kind_i),
      .coord_i     (tb_coord_i),
      .write_i     (write_i),
      .row_o       (tb_row_i),
      .quad_o      (tb_quad_i),
      .step_i      (tb_step_i),
      .action_i    (tb_action_i),
      .source_i    (tb_source_i),
      .flag_i      (tb_flag_i),
      .flag_o      (tb_flag_o),
      .build_ok_o  (tb_build_ok_o),
      .fault_o     (tb_fault_o)
  );

  always #50 clk_i = ~clk_i;

  // Reset falls after time 0, so the flops take it before the first edge
  initial #1 rst_ni = 1'b0;

  // --------------------------------------------------------------------------
  // Behavioural RAM and expectations
  // --------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned cycle = 0;
  fe_t ram[int unsigned];
  bit bad_parity[int unsigned];
  bdl_ram_rsp_t rsp_at[int unsigned];
  ram_expect_t req_q[$];
  eb_expect_t eb_q[$];
  int unsigned next_req_cycle;
  bit fault_at[int unsigned];
  int unsigned faults = 0;
  int unsigned row_reads = 0;
  int unsigned row_writes = 0;
  int unsigned zero_writes = 0;
  int unsigned cleanup_reads = 0;
  int unsigned tb_faults = 0;
  int unsigned digit_seen[int];
  int unsigned bdig_reads = 0;
  int unsigned bat_reads = 0;
  int unsigned bat_writes = 0;
  int unsigned sign_writes = 0;
  int unsigned empty_writes = 0;
  int unsigned empty_seen[curve_e];

  function automatic void error(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic fe_t ram_value(input int unsigned row);
    return ram.exists(row) ? ram[row] : {8{32'(row) ^ 32'h5a5a_0000}};
  endfunction

  function automatic bit own(input int unsigned c);
    return 1'((c % 4) & 1) == CtxId;
  endfunction

  // Table-builder address kinds
  function automatic int unsigned slot_entry(input int unsigned tbl, input int unsigned entry);
    return build_slot_i * SLOT_ROWS + (32 * tbl + entry) * ENTRY_ROWS;
  endfunction

  function automatic int unsigned lowest_bit(input int unsigned value);
    for (int unsigned i = 0; i < 5; i++) if (value[i]) return i;
    return 0;
  endfunction

  function automatic void tb_model(input bit write, output int unsigned first,
                                   output int unsigned rows);
    int unsigned step;
    int unsigned tbl;
    step  = 31 - 32'(tb_column_i);
    tbl   = 32'(tb_table_i);
    rows  = 3;
    first = 0;
    unique case (tb_kind_i)
      6'd0: first = slot_entry(tbl, step ^ (step >> 1));
      6'd1: first = slot_entry(3 - tbl, step);
      6'd2: first = slot_entry(tbl, 32'(tb_column_i));
      6'd3: begin
        first = ScratchBase + 96 + 4 * lowest_bit(step);
        rows  = 4;
      end
      6'd4: begin
        first = ScratchBase + 4 * (23 - tbl);
        rows  = 4;
      end
      6'd5: first = slot_entry(tbl, 0);
      6'd8, 6'd9, 6'd10, 6'd11, 6'd12, 6'd13: begin
        first = ScratchBase + 4 * (4 * (32'(tb_kind_i) - 8) + tbl);
        rows  = 4;
      end
      6'd16, 6'd17, 6'd18, 6'd19, 6'd20: begin
        first = ScratchBase + 96 + 4 * (32'(tb_kind_i) - 16);
        rows  = 4;
      end
      default: ;
    endcase
    if (write) first += 32'(tb_coord_i);
  endfunction

  // Radix-16 Booth digit of window w, with s[-1] = 0
  function automatic int booth_digit(input fe_t scalar, input int unsigned w);
    int value;
    value = -8 * int'(scalar[4*w+3]) + 4 * int'(scalar[4*w+2]) + 2 * int'(scalar[4*w+1]) +
        int'(scalar[4*w]);
    if (w != 0) value += int'(scalar[4*w-1]);
    return value;
  endfunction

  function automatic int unsigned record_first(input int unsigned base);
    return BatchFirst + RecordRows * base;
  endfunction

  // AM_BDIG: the scalar row, then the three rows of entry |d|. A zero digit
  // reads the identity rows, or on Pallas entry 1 with the empty mark.
  function automatic void expect_bdig(input bit half);
    int unsigned record;
    int unsigned first;
    int digit;
    bit empty;
    ram_expect_t entry;
    record = record_first(32'(batch_base_i) + 32'(param_i[8:7]));
    digit = booth_digit(ram_value(record + 1), 32'(window_i));
    digit_seen[digit] = digit_seen.exists(digit) ? digit_seen[digit] + 1 : 1;
    empty = (digit == 0) && (curve_i == CURVE_PALLAS);
    if (digit == 0) empty_seen[curve_i] = empty_seen.exists(curve_i) ? empty_seen[curve_i] + 1 : 1;
    first = (digit == 0) ? ScratchBase + 120 : record + 2 + 3 * ((digit < 0 ? -digit : digit) - 1);
    if (empty) first = record + 2;
    entry = '{1'b0, 1'b0, record + 1, '0, half, 0, 1'b0, '0, 1'b1, 2};
    req_q.push_back(entry);
    for (int unsigned i = 0; i < 3; i++) begin
      entry = '{
          1'b0,
          1'b0,
          first + i,
          '0,
          half,
          i,
          i == 2,
          fe_t'({empty, digit < 0}),
          1'b0,
          (i == 0) ? 4 : 2
      };
      req_q.push_back(entry);
    end
    bdig_reads++;
  endfunction

  // Issue of one access: expected requests in order
  function automatic void expect_access(input bit write, input amode_e amode, input fe_t wdata,
                                        input bit half);
    int unsigned first;
    int unsigned rows;
    ram_expect_t entry;
    first = 0;
    rows  = 4;
    if (req_q.size() == 0) begin
      next_req_cycle = own(cycle + 1) ? cycle + 1 : cycle + 2;
    end
    if (amode == AM_BDIG) begin
      expect_bdig(half);
      return;
    end
    unique case (amode)
      AM_COMB: begin
        first = slots_i[base_i] * SLOT_ROWS + (32 * param_i[1:0] + 32'(comb_idx_i)) * ENTRY_ROWS;
        rows  = ENTRY_ROWS;
      end
      AM_SCR:  first = ScratchBase + 32'(param_i);
      AM_SDIG: first = ScratchBase + 32'(param_i) + 4 * digit_i;
      AM_TB: begin
        tb_model(write, first, rows);
      end
      AM_BAT: begin
        first = record_first(32'(batch_base_i) + 32'(param_i[8:7])) + 32'(param_i[4:0]);
        rows  = 32'(param_i[6:5]) + 1;
        if (write) bat_writes++;
        else bat_reads++;
      end
      default: ;
    endcase
    if (write) rows = 1;
    for (int unsigned i = 0; i < rows; i++) begin
      entry.write      = write;
      entry.cleanup    = 1'b0;
      entry.row        = first + i;
      entry.wdata      = write ? wdata : '0;
      entry.half       = half;
      entry.coord      = i;
      entry.zero_after = !write && amode == AM_COMB && i == rows - 1;
      entry.after_data = '0;
      entry.scalar     = 1'b0;
      entry.gap        = 2;
      req_q.push_back(entry);
    end
  endfunction

  function automatic int unsigned pending(input bit half);
    int unsigned count;
    count = 0;
    foreach (req_q[i]) if (!req_q[i].write && !req_q[i].cleanup && req_q[i].half == half) count++;
    foreach (eb_q[i]) if (eb_q[i].half == half) count++;
    return count;
  endfunction

  function automatic bit busy_model();
    int unsigned left;
    bit cleanup;
    left = 0;
    cleanup = 1'b0;
    foreach (req_q[i]) begin
      if (req_q[i].cleanup) cleanup = 1'b1;
      else left++;
    end
    return cleanup || left > 1 || (left == 1 && !own(cycle));
  endfunction

  // --------------------------------------------------------------------------
  // Checker, sampled at every rising edge
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    bit cleanup;
    if (rst_ni) begin
      // Busy flags
      if (ram_busy_o !== busy_model()) begin
        error($sformatf("ram_busy_o = %b, expected %b", ram_busy_o, busy_model()));
      end
      if (eb_busy_o !== (pending(eb_cur_i) != 0)) begin
        error($sformatf("eb_busy_o = %b, expected %b", eb_busy_o, pending(eb_cur_i) != 0));
      end

      // RAM port
      if (ram_req_o.valid) begin
        cleanup = (req_q.size() != 0) && req_q[0].cleanup;
        if (!own(cycle)) error("request outside the own port cycle");
        if (req_q.size() == 0) begin
          error("unexpected RAM request");
        end else if (req_q[0].cleanup) begin
          if (ram_req_o.we || ram_req_o.row != row_t'(req_q[0].row)) error("bad clean-up read");
          cleanup_reads++;
          void'(req_q.pop_front());
        end else begin
          if (cycle != next_req_cycle) error("row request not in the expected port cycle");
          if (ram_req_o.we != req_q[0].write || ram_req_o.row != row_t'(req_q[0].row) ||
              ram_req_o.wdata != req_q[0].wdata) begin
            error($sformatf(
                  "request row %0d we %b, expected row %0d we %b",
                  ram_req_o.row,
                  ram_req_o.we,
                  req_q[0].row,
                  req_q[0].write
                  ));
          end
          if (req_q[0].write) begin
            ram[req_q[0].row] = req_q[0].wdata;
            row_writes++;
          end else begin
            if (!req_q[0].scalar) begin
              eb_q.push_back('{cycle + RAM_RD_LAT, req_q[0].half, req_q[0].coord,
                             ram_value(req_q[0].row)});
            end
            if (bad_parity.exists(req_q[0].row)) fault_at[cycle+RAM_RD_LAT+1] = 1'b1;
            if (req_q[0].zero_after) begin
              eb_q.push_back('{cycle + RAM_RD_LAT + 1, req_q[0].half, 3, req_q[0].after_data});
            end
            row_reads++;
          end
          void'(req_q.pop_front());
          next_req_cycle = cycle + ((req_q.size() != 0) ? req_q[0].gap : 2);
        end
        if (!ram_req_o.we) begin
          rsp_at[cycle+RAM_RD_LAT] = '{
              valid: 1'b1,
              rdata: ram_value(32'(ram_req_o.row)),
              perr: bad_parity.exists(32'(ram_req_o.row)) || cleanup
          };
        end
      end else if (req_q.size() != 0 && !req_q[0].cleanup && cycle == next_req_cycle) begin
        error("expected row request missing");
      end else if (ram_req_o != '0) begin
        error("idle request port not zero");
      end

      // Entry-buffer writes
      if (eb_we_o) begin
        if (eb_q.size() == 0 || eb_q[0].cycle != cycle) begin
          error("unexpected entry-buffer write");
        end else begin
          if (eb_half_o != eb_q[0].half || eb_coord_o != 2'(eb_q[0].coord) ||
              eb_data_o != eb_q[0].data) begin
            error($sformatf(
                  "entry-buffer write half %b coord %0d, expected half %b coord %0d",
                  eb_half_o,
                  eb_coord_o,
                  eb_q[0].half,
                  eb_q[0].coord
                  ));
          end
          if (eb_q[0].coord == 3 && eb_q[0].data == '0) zero_writes++;
          if (eb_q[0].coord == 3 && eb_q[0].data == fe_t'(1)) sign_writes++;
          if (eb_q[0].coord == 3 && eb_q[0].data == fe_t'(2)) empty_writes++;
          void'(eb_q.pop_front());
        end
      end else if (eb_q.size() != 0 && eb_q[0].cycle == cycle) begin
        error("expected entry-buffer write missing");
      end

      // Parity fault
      if (fault_o) begin
        faults++;
        if (!fault_at.exists(cycle)) error("unexpected fault_o");
      end else if (fault_at.exists(cycle)) begin
        error("parity error not reported");
      end
      if (fault_at.exists(cycle)) fault_at.delete(cycle);

      // Issue and clear take effect at this edge
      if (clear_i) begin
        req_q.delete();
        eb_q.delete();
        req_q.push_back('{1'b0, 1'b1, ScratchBase, '0, 1'b0, 0, 1'b0, '0, 1'b0, 2});
      end else if (req_i) begin
        if (ram_busy_o) error("test issued while busy");
        expect_access(write_i, amode_i, wdata_i, !eb_cur_i);
      end
    end

    // Phase and RAM response of the next cycle
    phase_i <= phase_t'((cycle + 1) % 4);
    if (rsp_at.exists(cycle + 1)) begin
      ram_rsp_i <= rsp_at[cycle+1];
      rsp_at.delete(cycle + 1);
    end else begin
      ram_rsp_i <= '0;
    end
    cycle++;
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic fe_t random_fe();
    fe_t value;
    for (int unsigned i = 0; i < FE_W / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [5:0] random_kind();
    int unsigned kind_class;
    kind_class = $urandom_range(2);
    unique case (kind_class)
      0:       return 6'($urandom_range(5));
      1:       return 6'(8 + $urandom_range(5));
      default: return 6'(16 + $urandom_range(4));
    endcase
  endfunction

  task automatic scramble_inputs();
    write_i      = 1'($urandom());
    amode_i      = amode_e'($urandom_range(5));
    param_i      = 9'($urandom());
    base_i       = 3'($urandom());
    batch_base_i = 7'($urandom());
    window_i     = 6'($urandom());
    comb_idx_i   = 5'($urandom());
    digit_i      = 4'($urandom_range(8));
    tb_kind_i    = random_kind();
    tb_column_i  = 5'($urandom_range(30));
    tb_table_i   = 5'((tb_kind_i == 6'd4) ? $urandom_range(22) : $urandom_range(3));
    tb_coord_i   = 2'($urandom_range(tb_kind_i inside {6'd0, 6'd1, 6'd2, 6'd5} ? 2 : 3));
    build_slot_i = 3'($urandom_range(Cfg.num_slots - 1));
    wdata_i      = random_fe();
    for (int unsigned i = 0; i < MAX_BASES; i++) slots_i[i] = 3'($urandom_range(Cfg.num_slots - 1));
  endtask

  // Record b = batch base + param[8:7] below 64, rows within the record
  task automatic batch_operands(input bit write);
    int unsigned record;
    int unsigned step;
    int unsigned rows;
    record       = $urandom_range(BATCH_MAX - 1);
    step         = $urandom_range(record < 3 ? record : 3);
    batch_base_i = 7'(record - step);
    rows         = write ? 1 : $urandom_range(1, 4);
    param_i      = {2'(step), 2'(rows - 1), 5'($urandom_range(RecordRows - rows))};
  endtask

  task automatic issue(input bit write, input amode_e amode, input bit keep = 1'b0);
    while (ram_busy_o) begin
      if (!req_i && $urandom_range(99) < 20) eb_cur_i = !eb_cur_i;
      @(negedge clk_i);
    end
    if (!keep) begin
      scramble_inputs();
      if (amode inside {AM_BAT, AM_BDIG}) batch_operands(write);
    end
    write_i = write;
    amode_i = amode;
    if (amode == AM_SDIG) param_i = 9'($urandom_range(SCRATCH_ROWS - 4 - 32));
    if (amode == AM_SCR) param_i = 9'($urandom_range(SCRATCH_ROWS - 4));
    req_i = 1'b1;
    @(negedge clk_i);
    req_i = 1'b0;
    scramble_inputs();
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      if ($urandom_range(99) < 20) eb_cur_i = !eb_cur_i;
      @(negedge clk_i);
    end
  endtask

  task automatic drain();
    while (req_q.size() != 0 || eb_q.size() != 0) @(negedge clk_i);
    idle(2);
  endtask

  task automatic clear();
    @(negedge clk_i);
    clear_i = 1'b1;
    @(negedge clk_i);
    clear_i = 1'b0;
  endtask

  task automatic tb_step(input int unsigned action, input bit flag);
    @(negedge clk_i);
    tb_step_i   = 1'b1;
    tb_action_i = 2'(action);
    tb_flag_i   = flag;
    @(negedge clk_i);
    tb_step_i = 1'b0;
    tb_flag_i = 1'b0;
  endtask

  // Masked Gray-walk, tooth and k-table flags, build-failed and release check
  task automatic check_tb_flags();
    int unsigned step;
    int unsigned bit_index;
    int unsigned previous;
    int unsigned current;
    int unsigned mask;
    bit want;
    for (int unsigned round = 0; round < 64; round++) begin
      tb_masks_i = 20'($urandom());
      for (int unsigned tbl = 0; tbl < 4; tbl++) begin
        tb_table_i = 5'(tbl);
        mask = 32'(tb_masks_i[5*tbl+:5]);
        tb_source_i = 6'd0;
        for (int unsigned column = 0; column < 31; column++) begin
          tb_column_i = 5'(column);
          #1;
          step      = 31 - column;
          previous  = (step - 1) ^ ((step - 1) >> 1);
          current   = step ^ (step >> 1);
          bit_index = lowest_bit(previous ^ current);
          want      = !(current[bit_index] ^ mask[bit_index]);
          if (tb_flag_o !== want) begin
            error($sformatf("Gray step %0d mask %0d subtract flag %b", step, mask, tb_flag_o));
          end
        end
        for (int unsigned tooth = 0; tooth < 5; tooth++) begin
          tb_source_i = 6'({3'(tooth), 3'd1});
          #1;
          if (tb_flag_o !== !mask[tooth]) error($sformatf("tooth %0d sign flag", tooth));
        end
      end
      mask = 32'(tb_masks_i[2:0]);
      for (int unsigned index = 1; index < 8; index++) begin
        tb_source_i = 6'({3'(index), 3'd2});
        #1;
        current   = index ^ (index >> 1);
        bit_index = lowest_bit(index);
        want      = !(current[bit_index] ^ mask[bit_index]);
        if (tb_flag_o !== want) error($sformatf("k-table step %0d mask %0d flag", index, mask));
      end
      for (int unsigned index = 0; index < 3; index++) begin
        tb_source_i = 6'({3'(index), 3'd3});
        #1;
        if (tb_flag_o !== mask[index]) error($sformatf("k-table mask bit %0d flag", index));
      end
    end
    tb_source_i = '0;

    @(negedge clk_i);
    tb_start_i = 1'b1;
    @(negedge clk_i);
    tb_start_i = 1'b0;
    if (!tb_build_ok_o) error("build-failed not cleared at start");
    tb_step(1, 1'b0);
    if (!tb_build_ok_o) error("build-failed set by a clear flag");
    tb_step(2, 1'b0);
    tb_step(1, 1'b1);
    if (tb_build_ok_o) error("build-failed not set");
    tb_step(1, 1'b0);
    if (tb_build_ok_o) error("build-failed not sticky");
    @(negedge clk_i);
    tb_start_i = 1'b1;
    @(negedge clk_i);
    tb_start_i = 1'b0;
    if (!tb_build_ok_o) error("build-failed not cleared at start");
    tb_step(1, 1'b1);
    clear();
    if (!tb_build_ok_o) error("build-failed not cleared by clear");
    drain();
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && tb_fault_o !== ($past(
            tb_step_i
        ) && $past(
            tb_action_i
        ) == 2'd2 && $past(
            tb_flag_i
        ))) begin
      error("release-check fault");
    end
    if (tb_fault_o) tb_faults++;
  end

  // Scalar row of base b with the five bits of window w set to pattern
  function automatic void set_window(input int unsigned base, input int unsigned w,
                                     input int unsigned pattern);
    fe_t value;
    value = random_fe();
    for (int unsigned i = 0; i < 5; i++) begin
      if (4 * w + i >= 1) value[4*w+i-1] = pattern[i];
    end
    ram[record_first(base)+1] = value;
  endfunction

  // Directed AM_BDIG read of base b (as batch base + step) at window w
  task automatic issue_bdig(input int unsigned base, input int unsigned w);
    int unsigned step;
    while (ram_busy_o) @(negedge clk_i);
    scramble_inputs();
    step         = $urandom_range(base < 3 ? base : 3);
    batch_base_i = 7'(base - step);
    param_i      = {2'(step), 7'($urandom())};
    window_i     = 6'(w);
    issue(1'b0, AM_BDIG, 1'b1);
  endtask

  // Entry rows of every base hold values that name base, entry and coordinate
  task automatic fill_batch();
    for (int unsigned b = 0; b < BATCH_MAX; b++) begin
      for (int unsigned r = 0; r < RecordRows; r++) begin
        ram[record_first(b)+r] = {random_fe()} ^ fe_t'((b << 8) | r);
      end
    end
    for (int unsigned r = 120; r < 123; r++) ram[ScratchBase+r] = random_fe();
  endtask

  // Digits -8 to 8 at windows 0, 63 and between, on the curve given
  task automatic check_digits(input curve_e curve);
    drain();
    curve_i = curve;
    digit_seen.delete();
    for (int unsigned pattern = 0; pattern < 32; pattern++) begin
      set_window(pattern, 0, pattern);
      issue_bdig(pattern, 0);
      set_window(63 - pattern, 63, pattern);
      issue_bdig(63 - pattern, 63);
      set_window(pattern + 16, 1 + pattern, pattern);
      issue_bdig(pattern + 16, 1 + pattern);
      if ($urandom_range(1) != 0) idle($urandom_range(3));
    end
    for (int d = -8; d <= 8; d++) begin
      if (!digit_seen.exists(d)) error($sformatf("digit %0d never read on curve %0d", d, curve));
    end
    drain();
  endtask

  // Curve of the next run of accesses, changed only while the unit is idle
  task automatic pick_curve();
    drain();
    curve_i = curve_e'($urandom_range(2));
  endtask

  int unsigned seed = 1;
  amode_e mode;
  bit write;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
    end
    void'($urandom(seed));

    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);

    // Directed: each mode read, the two write modes, back to back
    issue(1'b0, AM_COMB);
    issue(1'b0, AM_SCR);
    issue(1'b0, AM_SDIG);
    issue(1'b0, AM_TB);
    issue(1'b1, AM_SCR);
    issue(1'b1, AM_TB);
    issue(1'b0, AM_SCR);
    drain();

    // Batch modes: reads and writes of records, then every Booth digit
    fill_batch();
    issue(1'b0, AM_BAT);
    issue(1'b1, AM_BAT);
    issue(1'b0, AM_BDIG);
    issue(1'b0, AM_BDIG);
    issue(1'b0, AM_SCR);
    issue(1'b0, AM_BDIG);
    issue(1'b1, AM_BAT);
    issue(1'b0, AM_COMB);
    drain();
    check_digits(CURVE_ED25519);
    check_digits(CURVE_JUBJUB);
    check_digits(CURVE_PALLAS);

    // Random mix with random gaps and swaps
    for (int unsigned i = 0; i < NumAccesses; i++) begin
      if (i % 250 == 0) pick_curve();
      write = ($urandom_range(99) < 30);
      mode  = amode_e'($urandom_range(5));
      if (write) begin
        unique case ($urandom_range(
            2
        ))
          0:       mode = AM_SCR;
          1:       mode = AM_TB;
          default: mode = AM_BAT;
        endcase
      end
      issue(write, mode);
      if ($urandom_range(99) < 40) idle($urandom_range(6));
    end
    drain();

    // Parity errors on job reads
    for (int unsigned i = 0; i < SCRATCH_ROWS; i += 2) bad_parity[ScratchBase+i] = 1'b1;
    issue(1'b0, AM_SCR);
    drain();
    issue(1'b0, AM_SDIG);
    drain();
    bad_parity.delete();
    if (faults == 0) error("no parity fault seen");

    // Parity errors on the scalar row and on one entry row of AM_BDIG
    set_window(5, 7, 5'b00110);
    bad_parity[record_first(5)+1] = 1'b1;
    faults = 0;
    issue_bdig(5, 7);
    drain();
    if (faults != 1) error("parity error on the scalar row not reported once");
    bad_parity.delete();
    set_window(9, 30, 5'b11010);
    bad_parity[record_first(9)+2+3*2+1] = 1'b1;
    faults = 0;
    issue_bdig(9, 30);
    drain();
    if (faults != 1) error("parity error on the entry row not reported once");
    bad_parity.delete();
    set_window(11, 12, 5'b00000);
    bad_parity[ScratchBase+122] = 1'b1;
    faults = 0;
    issue_bdig(11, 12);
    drain();
    if (faults != 1) error("parity error on an identity row not reported once");
    bad_parity.delete();
    curve_i = CURVE_PALLAS;
    set_window(13, 12, 5'b11111);
    bad_parity[record_first(13)+3] = 1'b1;
    faults = 0;
    issue_bdig(13, 12);
    drain();
    if (faults != 1) error("parity error on entry 1 of a zero digit not reported once");
    bad_parity.delete();

    // Clear at each step of an AM_BDIG read, the digit register included
    for (int unsigned wait_cycles = 0; wait_cycles < 12; wait_cycles++) begin
      curve_i = curve_e'(wait_cycles % 3);
      set_window(20, 40, (wait_cycles % 2 != 0) ? 5'b11111 : 5'b10001);
      issue_bdig(20, 40);
      idle(wait_cycles);
      clear();
      if (dut.booth_q != '0 || dut.window_q != '0 || dut.row_q != '0 || dut.zero_empty_q) begin
        error("AM_BDIG latches survive clear");
      end
      drain();
    end
    issue(1'b0, AM_BDIG);
    drain();
    if (dut.booth_q != '0 || dut.window_q != '0) error("digit left after the last row");

    // Clear in the middle of a read, then the clean-up read with bad parity
    issue(1'b0, AM_SCR);
    clear();
    drain();
    issue(1'b0, AM_COMB);
    idle(1);
    clear();
    drain();
    issue(1'b1, AM_SCR);
    clear();
    drain();
    if (cleanup_reads != 15) error("clean-up reads missing");

    issue(1'b0, AM_SDIG);
    drain();

    check_tb_flags();
    tb_step(2, 1'b1);
    tb_step(2, 1'b0);
    tb_step(1, 1'b1);
    @(negedge clk_i);
    if (tb_faults != 1) error("release-check fault count");

    $display("%0d row reads, %0d row writes, %0d zero writes, %0d clean-up reads, %0d faults",
             row_reads, row_writes, zero_writes, cleanup_reads, faults);
    $display("%0d AM_BAT reads, %0d AM_BAT writes, %0d AM_BDIG reads, %0d sign writes", bat_reads,
             bat_writes, bdig_reads, sign_writes);
    $display("%0d empty marks, zero digits on Ed25519 %0d, Jubjub %0d, Pallas %0d", empty_writes,
             empty_seen[CURVE_ED25519], empty_seen[CURVE_JUBJUB], empty_seen[CURVE_PALLAS]);
    foreach (digit_seen[d]) $display("digit %0d read %0d times", d, digit_seen[d]);
    if (sign_writes == 0) error("no negative digit seen");
    if (empty_writes == 0) error("no empty mark seen");
    foreach (empty_seen[c]) begin
      if (empty_seen[c] == 0) error($sformatf("no zero digit on curve %0d", c));
    end
    if (empty_seen.size() != 3) error("zero digits not read on every curve");
    if (errors == 0) begin
      $display("PASS tb_memop");
      $finish;
    end else begin
      $display("FAIL tb_memop: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $display("FAIL tb_memop: watchdog expired");
    $fatal(1);
  end

endmodule
