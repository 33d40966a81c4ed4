package tb_activity_pkg;

  // flip-flops clocked per unit, summed over the cycles out of reset
  longint unsigned lnk_rx_clocked = 0;
  longint unsigned twr_cal_clocked = 0;

endpackage
