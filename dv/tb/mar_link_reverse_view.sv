// Reverse word decoder for the checkers

`include "mar_defs.vh"

module mar_link_reverse_view (
    input  logic [`MAR_REV_W-1:0] word,
    output logic [`MAR_REV_W-1:0] fixed,
    output logic                  good
);
  logic bad;

  mar_ecc_dec #(
      .DATA_W (`MAR_RCODE_K),
      .CHECK_W(`MAR_RCODE_R + 1)
  ) u_reverse (
      .data(word[`MAR_RCODE_DATA]),
      .check(word[`MAR_REV_RCHK]),
      .corrected_data(fixed[`MAR_RCODE_DATA]),
      .corrected_check(fixed[`MAR_REV_RCHK]),
      .syndrome(),
      .corrected(),
      .uncorrectable(bad)
  );

  assign good = !bad;
endmodule
