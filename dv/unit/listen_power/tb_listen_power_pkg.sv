// Listen power testbench state

package tb_listen_power_pkg;

  localparam string CountsFile = "listen_counts.txt";

  // Measurement window, opened and closed on the falling clock edge
  bit measure = 1'b0;

  // Macro enables seen anywhere after reset
  bit out_of_reset = 1'b0;
  longint unsigned sram_ce_cycles = 0;

endpackage
