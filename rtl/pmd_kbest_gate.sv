// K-best clock enable

module pmd_kbest_gate (
    input logic rst_n,

    input logic active,
    input logic re_valid,
    input logic info_valid,
    input logic param_valid,
    input logic kbest_busy,
    input logic list_busy,

    output logic enable
);

  // Enable the clock in reset, for every valid input and while an RE is in flight
  assign enable = !rst_n || active || re_valid || info_valid || param_valid || kbest_busy ||
      list_busy;

endmodule
