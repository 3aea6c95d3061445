// H3 hashes of a {guest, window, region} key, one row index per sub-table
module nk_binmap_hash #(
    parameter int unsigned NUM_SUBTABLES = nk_pkg::NUM_SUBTABLES,
    parameter int unsigned SUBTABLE_DEPTH = nk_pkg::SUBTABLE_DEPTH,
    localparam int unsigned ROW_W = (SUBTABLE_DEPTH > 1) ? $clog2(SUBTABLE_DEPTH) : 1
) (
    input logic [nk_pkg::TRK_KEY_W-1:0] key,
    output logic [NUM_SUBTABLES-1:0][ROW_W-1:0] row
);

  localparam int unsigned MAX_SUBTABLES = 4;
  localparam int unsigned MAX_ROW_W = 7;

  // Row bit b of sub-table t is the parity of the key bits selected by MATRIX[t][b]. The three
  // guest bits on top were picked so that the eight guests of one window and region land on
  // eight different rows of every sub-table. Each sub-table's seven rows stay linearly
  // independent, and so do all 28. Over the low seven region bits every sub-table has full
  // rank, so 128 aligned regions of one window take 128 different rows in each.
  localparam logic [nk_pkg::TRK_KEY_W-1:0] MATRIX[MAX_SUBTABLES][MAX_ROW_W] = '{
      '{
          49'h1_6A5B_3C91_D7E4,
          49'h0_DF08_6B2D_94C3,
          49'h1_BC7E_A015_6F29,
          49'h0_4B93_F4C6_2E35,
          49'h1_ED61_58B7_A3F0,
          49'h0_95CA_E932_0D8B,
          49'h1_3E24_7D9F_C156
      },
      '{
          49'h0_DA7F_C2E5_3B90,
          49'h1_B359_0E8C_D74A,
          49'h1_4CE6_9B41_A58F,
          49'h1_EF1B_D673_08C4,
          49'h0_5690_2AFD_E57B,
          49'h1_38A4_E15C_97D2,
          49'h0_8753_B8A6_4CE1
      },
      '{
          49'h1_A5D8_41F3_6A9C,
          49'h0_5B2E_976A_C035,
          49'h0_FA60_C5D9_1EA7,
          49'h1_4E9D_3A27_F458,
          49'h0_B1F5_6C08_B2AD,
          49'h1_DC4B_F093_5D6E,
          49'h1_2687_1E4A_C9F3
      },
      '{
          49'h1_FD3C_8F61_4A27,
          49'h1_4A86_D3B9_72E4,
          49'h0_AE5A_0B7C_E819,
          49'h1_9395_E64F_03BA,
          49'h1_34E1_7A28_D6C5,
          49'h0_CF70_29D5_B84E,
          49'h0_6B0F_C4E3_6571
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
