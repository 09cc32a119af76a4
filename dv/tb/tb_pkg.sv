// Testbench classes

`timescale 1ns / 1ps

package tb_pkg;
  `include "tb_model.svh"
  `include "tb_regs.svh"
  `include "tb_log.svh"
  `include "tb_apb.svh"
  `include "tb_digitizer.svh"
  `include "tb_axi_mem.svh"
  `include "tb_sb.svh"
  `include "tb_hist.svh"
  `include "tb_turn.svh"
  `include "tb_env.svh"
endpackage
