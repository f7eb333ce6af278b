// Checker of the tile calculator's reciprocal constants over their whole input ranges.
module prs_seq_recip_chk #(
    parameter integer RECIP3_M = 683,
    parameter integer RECIP7_M = 293,
    parameter integer RECIP5_M = 1639
) ();

  // The tiler checker holds every tile to these, so they bound each z.
  localparam integer ROWS_MAX = 256;
  localparam integer ROW_GROUPS_MAX = 256 * 96;

  function automatic bit exact(input int divisor, input int multiplier, input int shift,
                               input int top);
    for (int z = 0; z <= top; z++) begin
      if (((z * multiplier) >> shift) != z / divisor) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // WHOLE RANGES
  initial begin
    a_rows_third_exact :
    assert (exact(3, RECIP3_M, 11, ROWS_MAX + 2));
    a_beats_third_exact :
    assert (exact(3, RECIP3_M, 11, (ROW_GROUPS_MAX + 31) / 32 + 2));
    a_rows_seventh_exact :
    assert (exact(7, RECIP7_M, 11, ROWS_MAX + 6));
    a_beats_fifth_exact :
    assert (exact(5, RECIP5_M, 13, (ROW_GROUPS_MAX + 15) / 16 + 4));
  end

endmodule

bind prs_seq_tile_calc prs_seq_recip_chk #(
    .RECIP3_M(int'(RECIP3_M)),
    .RECIP7_M(int'(RECIP7_M)),
    .RECIP5_M(int'(RECIP5_M))
) u_prs_seq_recip_chk ();
