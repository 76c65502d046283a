// Forward word decoder for the checkers

`include "mar_defs.vh"

module mar_link_word_view (
    input  logic [`MAR_FWD_W-1:0] word,
    output logic [`MAR_FWD_W-1:0] fixed,
    output logic                  good
);
  logic control_bad;
  logic data_bad;

  mar_ecc_dec #(
      .DATA_W (`MAR_CCODE_K),
      .CHECK_W(`MAR_CCODE_R + 1)
  ) u_control (
      .data(word[`MAR_CCODE_DATA]),
      .check(word[`MAR_FWD_CCHK]),
      .corrected_data(fixed[`MAR_CCODE_DATA]),
      .corrected_check(fixed[`MAR_FWD_CCHK]),
      .syndrome(),
      .corrected(),
      .uncorrectable(control_bad)
  );

  mar_ecc_dec #(
      .DATA_W (`MAR_DCODE_K),
      .CHECK_W(`MAR_DCODE_R + 1)
  ) u_data (
      .data(word[`MAR_DCODE_DATA]),
      .check(word[`MAR_FWD_DCHK]),
      .corrected_data(fixed[`MAR_DCODE_DATA]),
      .corrected_check(fixed[`MAR_FWD_DCHK]),
      .syndrome(),
      .corrected(),
      .uncorrectable(data_bad)
  );

  assign good = !control_bad && !data_bad;
endmodule
