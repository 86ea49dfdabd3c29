// =============================================================================
// dzg_polar_construct_rom.sv : reliability and rank rows per code length
// =============================================================================

module dzg_polar_construct_rom
  import dzg_polar_pkg::*;
  import dzg_polar_table::*;
(
    input  logic       [                      NLOG_W-1:0] build_rom_n_log,
    input  logic       [NMAX_LOG-$clog2(ROW_ENTRIES)-1:0] build_rom_row,
    output table_row_t                                    rom_build_sequence,
    output table_row_t                                    rom_build_rank
);

  // Only the lengths of the build are instantiated, so a small N_MAX keeps
  // none of the larger tables.
  table_row_t sequence_rows[N_MIN_LOG:NMAX_LOG];
  table_row_t rank_rows    [N_MIN_LOG:NMAX_LOG];

  for (genvar n = N_MIN_LOG; n <= NMAX_LOG; n++) begin : g_length
    localparam int LengthRowW = n - $clog2(ROW_ENTRIES);

    logic [LengthRowW-1:0] row;

    assign row = build_rom_row[LengthRowW-1:0];

    case (n)
      5: begin : g_n5
        assign sequence_rows[n] = sequence_row_n5(row);
        assign rank_rows[n]     = rank_row_n5(row);
      end
      6: begin : g_n6
        assign sequence_rows[n] = sequence_row_n6(row);
        assign rank_rows[n]     = rank_row_n6(row);
      end
      7: begin : g_n7
        assign sequence_rows[n] = sequence_row_n7(row);
        assign rank_rows[n]     = rank_row_n7(row);
      end
      8: begin : g_n8
        assign sequence_rows[n] = sequence_row_n8(row);
        assign rank_rows[n]     = rank_row_n8(row);
      end
      9: begin : g_n9
        assign sequence_rows[n] = sequence_row_n9(row);
        assign rank_rows[n]     = rank_row_n9(row);
      end
      default:
      begin : g_n10
        assign sequence_rows[n] = sequence_row_n10(row);
        assign rank_rows[n]     = rank_row_n10(row);
      end
    endcase
  end

  always_comb begin
    rom_build_sequence = '0;
    rom_build_rank     = '0;
    for (int n = N_MIN_LOG; n <= NMAX_LOG; n++) begin
      if (build_rom_n_log == NLOG_W'(n)) begin
        rom_build_sequence = sequence_rows[n];
        rom_build_rank     = rank_rows[n];
      end
    end
  end

  if ((NMAX_LOG < TABLE_N_MIN_LOG) || (NMAX_LOG > TABLE_N_MAX_LOG)) begin : g_size_check
    $error("construct tables hold NMAX_LOG %0d to %0d", TABLE_N_MIN_LOG, TABLE_N_MAX_LOG);
  end

endmodule
