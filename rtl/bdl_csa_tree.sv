// ============================================================================
// bdl_csa_tree.sv : carry-save compressor tree over equal-width rows
// ============================================================================

module bdl_csa_tree #(
    parameter int unsigned Rows    = 3,
    parameter int unsigned OutRows = 2,
    parameter int unsigned Width   = 8
) (
    input  logic [   Rows-1:0][Width-1:0] rows_i,
    output logic [OutRows-1:0][Width-1:0] rows_o
);

  // Rows and carries wrap at Width bits. The result is exact as long as the
  // sum of all rows fits in Width bits, because no 3:2 step can then carry
  // out of the top column.

  if (Rows <= OutRows) begin : g_done
    for (genvar k = 0; k < OutRows; k++) begin : g_row
      if (k < Rows) begin : g_keep
        assign rows_o[k] = rows_i[k];
      end else begin : g_zero
        assign rows_o[k] = '0;
      end
    end
  end else begin : g_level
    localparam int unsigned Groups = Rows / 3;
    localparam int unsigned Spare = Rows - 3 * Groups;
    localparam int unsigned NextRows = Rows - Groups;

    logic [NextRows-1:0][Width-1:0] next_rows;

    // 3:2 compressors
    for (genvar g = 0; g < Groups; g++) begin : g_group
      logic [Width-1:0] x, y, z;

      assign x                = rows_i[3*g];
      assign y                = rows_i[3*g+1];
      assign z                = rows_i[3*g+2];
      assign next_rows[2*g]   = x ^ y ^ z;
      assign next_rows[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    // Rows left over
    for (genvar k = 0; k < Spare; k++) begin : g_spare
      assign next_rows[2*Groups+k] = rows_i[3*Groups+k];
    end

    bdl_csa_tree #(
        .Rows   (NextRows),
        .OutRows(OutRows),
        .Width  (Width)
    ) u_next (
        .rows_i(next_rows),
        .rows_o(rows_o)
    );
  end

endmodule
