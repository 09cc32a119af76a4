// Random start of the SRAM models

module hth_gls_sram_1p_fill;

  // Fill every word and the read register of the kit's single-port model
  initial begin
    for (int i = 0; i < $size(SRAM_1P_behavioral_bm_bist.memory); i++) begin
      SRAM_1P_behavioral_bm_bist.memory[i] = {$urandom, $urandom};
    end
    SRAM_1P_behavioral_bm_bist.dr_r = {$urandom, $urandom};
  end

endmodule

module hth_gls_sram_2p_fill;

  // Fill every word and both read registers of the kit's two-port model
  initial begin
    for (int i = 0; i < $size(SRAM_2P_behavioral_bm_bist.mem_arr); i++) begin
      SRAM_2P_behavioral_bm_bist.mem_arr[i] = {$urandom, $urandom};
    end
    SRAM_2P_behavioral_bm_bist.dr_a_r = {$urandom, $urandom};
    SRAM_2P_behavioral_bm_bist.dr_b_r = {$urandom, $urandom};
  end

endmodule

bind SRAM_1P_behavioral_bm_bist hth_gls_sram_1p_fill u_fill ();
bind SRAM_2P_behavioral_bm_bist hth_gls_sram_2p_fill u_fill ();
