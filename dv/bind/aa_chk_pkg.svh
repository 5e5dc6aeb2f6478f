// Bench controls of the bound checkers
`ifndef AA_CHK_PKG_SVH
`define AA_CHK_PKG_SVH

package aa_chk_pkg;

  // Reset of the trees as the bench derives it from its own rst pin
  logic tb_reset;

  // Assertion enables, one per checker
  bit   ctl_chk_on = 1'b1;
  bit   out_chk_on = 1'b1;

endpackage

`endif
