// Glitch injection state
package aa_tb_inject_pkg;

  // Pending glitch request
  int glitch_kind = 0;
  int glitch_copy = 0;
  int glitch_bit = 0;
  int glitch_wait = 1;
  int glitch_busy = 0;
  int glitch_done = 0;
  int glitch_points = 0;
  event glitch_fire;

endpackage
