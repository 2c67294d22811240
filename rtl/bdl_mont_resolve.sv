// ============================================================================
// bdl_mont_resolve.sv : chunk sums plus boundary carries to binary
// ============================================================================

module bdl_mont_resolve #(
    parameter  int unsigned ChunkW = 64,
    parameter  int unsigned Chunks = 4,
    parameter  int unsigned TopW   = 2,
    localparam int unsigned Width  = Chunks * ChunkW + TopW
) (
    input  logic [ Width-1:0] chunks_i,
    input  logic [Chunks-1:0] carries_i,
    output logic [ Width-1:0] sum_o
);

  // carries_i[k] enters the bottom of chunk k+1, the last one the top field.
  // A chunk takes at most two carries, so x+1 and x+2 are formed in parallel
  // and only a select chain runs between the chunks.

  logic [Chunks-1:1][ChunkW-1:0] chunk;
  logic [Chunks-1:1][ChunkW-1:0] plus_one;
  logic [Chunks-1:1][ChunkW-1:0] plus_two;
  logic [Chunks-1:1]             all_ones;
  logic [Chunks-1:1]             high_ones;

  // Increments per chunk
  for (genvar k = 1; k < Chunks; k++) begin : g_chunk
    assign chunk[k]     = chunks_i[k*ChunkW+:ChunkW];
    assign plus_one[k]  = chunk[k] + ChunkW'(1);
    assign plus_two[k]  = chunk[k] + ChunkW'(2);
    assign all_ones[k]  = &chunk[k];
    assign high_ones[k] = &chunk[k][ChunkW-1:1];
  end

  // Select chain
  always_comb begin
    logic carry;
    sum_o[ChunkW-1:0] = chunks_i[ChunkW-1:0];
    carry             = 1'b0;
    for (int unsigned k = 1; k < Chunks; k++) begin
      unique case ({
        carries_i[k-1], carry
      })
        2'b00: begin
          sum_o[k*ChunkW+:ChunkW] = chunk[k];
          carry                   = 1'b0;
        end
        2'b11: begin
          sum_o[k*ChunkW+:ChunkW] = plus_two[k];
          carry                   = high_ones[k];
        end
        default: begin
          sum_o[k*ChunkW+:ChunkW] = plus_one[k];
          carry                   = all_ones[k];
        end
      endcase
    end
    sum_o[Width-1-:TopW] = chunks_i[Width-1-:TopW] + TopW'(carries_i[Chunks-1]) + TopW'(carry);
  end

endmodule
