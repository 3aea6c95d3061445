// H3 hashes of a region key, one row index per sub-table
module nk_binmap_hash #(
    parameter int unsigned NUM_SUBTABLES = nk_pkg::NUM_SUBTABLES,
    parameter int unsigned SUBTABLE_DEPTH = nk_pkg::SUBTABLE_DEPTH,
    localparam int unsigned ROW_W = (SUBTABLE_DEPTH > 1) ? $clog2(SUBTABLE_DEPTH) : 1
) (
    input logic [nk_pkg::KEY_W-1:0] key,
    output logic [NUM_SUBTABLES-1:0][ROW_W-1:0] row
);

  localparam int unsigned MAX_SUBTABLES = 4;
  localparam int unsigned MAX_ROW_W = 7;

  // Row bit b of sub-table t is the parity of the key bits selected by MATRIX[t][b]. Each
  // sub-table's seven rows are linearly independent, and so are all 28 together.
  localparam logic [nk_pkg::KEY_W-1:0] MATRIX[MAX_SUBTABLES][MAX_ROW_W] = '{
      '{
          46'h2A5B_3C91_D7E4,
          46'h1F08_6B2D_94C3,
          46'h3C7E_A015_6F29,
          46'h0B93_F4C6_2E75,
          46'h2D61_58B7_A3F0,
          46'h15CA_E932_0D8B,
          46'h3E24_7D9F_C156
      },
      '{
          46'h1A7F_C2E5_3B90,
          46'h3359_0E8C_D74A,
          46'h0CE6_9B41_A58F,
          46'h2F1B_D673_08C4,
          46'h1690_2AFD_E53B,
          46'h38A4_E15C_97D2,
          46'h0753_B8A6_4CE1
      },
      '{
          46'h25D8_41F3_6A9C,
          46'h1B2E_976A_C035,
          46'h3A60_C5D9_1EB7,
          46'h0E9D_3A27_F458,
          46'h31F5_6C08_B2AD,
          46'h1C4B_F093_5D6E,
          46'h2687_1E4A_C9F3
      },
      '{
          46'h3D3C_8F61_4A27,
          46'h0A86_D3B9_72E4,
          46'h2E5A_0B7C_E819,
          46'h1395_E64F_03BA,
          46'h34E1_7A28_D6C5,
          46'h0F70_29D5_B84E,
          46'h2B0F_C4E3_6571
      }
  };

  if (NUM_SUBTABLES > MAX_SUBTABLES || ROW_W > MAX_ROW_W) begin : g_size_check
    $error("nk_binmap_hash: at most four sub-tables of 128 rows");
  end

  always_comb begin
    for (int t = 0; t < NUM_SUBTABLES; t++) begin
      for (int b = 0; b < ROW_W; b++) begin
        row[t][b] = ^(key & MATRIX[t][b]);
      end
    end
  end

endmodule
