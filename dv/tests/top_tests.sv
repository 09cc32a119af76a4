// Top-level tests

`timescale 1ns / 1ps

package tb_tests;
  import tb_pkg::*;

  class tb_test;
    tb_env env;
    string name;

    function new(tb_env env, string name);
      this.env  = env;
      this.name = name;
    endfunction

    virtual task body();
    endtask

    task automatic run();
      tb_log::test_name = name;
      tb_log::info($sformatf("test %s: start", name));
      env.start();
      env.reset();
      body();
      tb_log::info($sformatf("test %s: done at cycle %0d", name, env.ctl.cycle));
      env.finish();
    endtask

    static function int clog2(int value);
      int r = 0;
      while ((1 << r) < value) r++;
      return r;
    endfunction

    static function int stages(int log2n);
      return (log2n + 1) / 2;
    endfunction

    // Charged cost of a trace frame from the COST register definition
    static function int budget_cost(int log2n);
      return stages(log2n) * ((1 << log2n) / 8 + 16) + 32;
    endfunction

    // Choose a sample period that one engine keeps up with
    static function int period_for(int log2n, int hop, bit raw);
      int cost = budget_cost(log2n);
      int unload = raw ? (1 << log2n) / 2 + 8 : 0;
      int need = cost > unload ? cost : unload;
      int period = (need + hop - 1) / hop;
      return period < 1 ? 1 : (period > 16 ? 16 : period);
    endfunction

    static function int record_bytes(tb_setup s);
      return 64 + (s.raw ? 8 * (1 << s.log2n) : 2 * (1 << s.log2p));
    endfunction

    task automatic expect_counter(int ch, bit [7:0] offset, longint unsigned expected, string what);
      bit [31:0] value;
      env.read_counter(ch, offset, value);
      tb_log::check_eq(value, expected, $sformatf("ch%0d %s", ch, what));
    endtask

    task automatic expect_event(int ch, int bit_index, bit expected, string what);
      bit [31:0] events;
      env.ch_read(ch, C_EVENTS, events);
      tb_log::check(
          events[bit_index] == expected, $sformatf(
          "ch%0d EVENTS 0x%03h: %s bit %0d should be %0d", ch, events, what, bit_index, expected));
    endtask

    // Run one configuration for a number of frames and compare every record
    task automatic run_frames(int ch, tb_setup s, int frames, int period, bit lazy = 0);
      int unsigned samples = (1 << s.log2n) + (frames - 1) * s.hop;
      int unsigned want;
      env.configure(ch, s, lazy);
      env.dig.cfg[ch].period = period;
      env.stream(ch, samples);
      env.sb.track[ch].advance();
      want = env.sb.track[ch].records_expected;
      env.wait_records(ch, want, 100 * samples * period + 200000);
      expect_counter(ch, C_FRAMES, frames, "FRAMES");
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      expect_counter(ch, C_RECORD_DROPS, 0, "RECORD_DROPS");
      expect_counter(ch, C_RECORDS, want, "RECORDS");
      env.disable_channel(ch);
      tb_log::check(env.sb.matched[ch] == want && env.sb.missing[ch] == 0, $sformatf(
                    "ch%0d %s: %0d of %0d records matched, %0d missing",
                    ch,
                    s.describe(),
                    env.sb.matched[ch],
                    want,
                    env.sb.missing[ch]
                    ));
      tb_log::info(
          $sformatf(
          "ch%0d %s: %0d frames, %0d records matched", ch, s.describe(), frames, env.sb.matched[ch]
          ));
    endtask
  endclass

  // One channel at every size, hop, window, detector and record kind
  class test_one_channel extends tb_test;
    function new(tb_env env);
      super.new(env, "one_channel");
      tb_log::watchdog = 3_000_000;
    endfunction

    task automatic body();
      int index = 0;
      for (int log2n = 6; log2n <= 12; log2n++) begin
        int n_points = 1 << log2n;
        int hops[5] = '{n_points / 4, n_points / 2, n_points, (3 * n_points / 4) | 1, n_points / 2};
        for (int h = 0; h < 5; h++) begin
          int ch = index % 8;
          int max_base = (2048 - n_points / 2) / 32;
          tb_setup s = new(ch);
          s.fs_base = 0;
          s.fs_count = 32;
          s.tr_base = 8 * (index % 64);
          s.tr_size = 4096;
          s.log2n = log2n;
          s.hop = hops[h];
          s.raw = h == 4;
          s.table_id = index % 4;
          s.win_base = (index * 7) % (max_base + 1);
          s.detector = index % 3;
          s.log2p = 3 + (index % (log2n - 2));
          s.trace_mode = h == 4 ? 0 : (index % 5);
          s.avg_shift = s.trace_mode == 2 ? 1 : (s.trace_mode == 1 ? 2 : 0);
          s.slot_log2 = clog2(record_bytes(s)) < 6 ? 6 : clog2(record_bytes(s));
          s.slot_count = 4 + index % 5;
          s.ring_base = 32'h1000_0000 + 32'(index) * 32'h0010_0000;
          env.dig.cfg[ch].pattern = tb_pattern_e'(index % 5 == 2 ? PAT_FULL_SCALE : index % 4 ==
                                                  3 ? PAT_RAMP : index % 2 ? PAT_TONE : PAT_RANDOM);
          env.dig.cfg[ch].tone_milli = 13 + 31 * index % 400;
          env.dig.cfg[ch].amplitude = 1000 + (index * 2311) % 31000;
          env.dig.cfg[ch].noise = index % 3 * 8;
          env.dig.cfg[ch].gap_pct = index % 3 == 0 ? 20 : 0;
          env.dig.cfg[ch].stamp_mode = index % 2 ? TS_CHANNEL : TS_GLOBAL;
          env.dig.cfg[ch].stamp_base = 64'hFFFF_FFFF_FFFF_FFFF - 64'(2 * n_points);
          env.dig.cfg[ch].stamp_step = 1 + index % 3;
          env.load_window(s.table_id, s.win_base, log2n, index % 4);
          tb_log::info($sformatf("config %0d on ch%0d: %s", index, ch, s.describe()));
          run_frames(ch, s, s.trace_mode == 2 ? 4 : 3, period_for(log2n, s.hop, s.raw));
          index++;
        end
      end
    endtask
  endclass

  // Multitone SQNR of the raw bins at 4096 points
  class test_sqnr extends tb_test;
    function new(tb_env env);
      super.new(env, "sqnr_4096");
      tb_log::watchdog = 400_000;
    endfunction

    task automatic body();
      bit [31:0] samples[4096];
      bit [15:0] half[2048];
      string bins_path = "sqnr_bins.txt";
      string command;
      tb_setup s = new(0);
      int fd;
      int rc;
      bit [7:0] rec[];

      void'($value$plusargs("bins=%s", bins_path));
      foreach (samples[i]) samples[i] = 'x;
      foreach (half[i]) half[i] = 'x;
      $readmemh("dv/tests/cases/multitone_4096_iq.hex", samples);
      $readmemh("dv/tests/cases/multitone_4096_win.hex", half);
      foreach (samples[i])
        if ($isunknown(samples[i])) begin
          tb_log::error($sformatf("multitone sample %0d missing from the stimulus file", i));
          return;
        end
      foreach (half[i])
        if ($isunknown(half[i])) begin
          tb_log::error($sformatf("window entry %0d missing from the stimulus file", i));
          return;
        end

      // Load the window and the stimulus
      tb_log::info("sqnr: loading the window into table 0");
      for (int i = 0; i < 2048; i += 2) begin
        env.apb.wr(TABLE_BASE + 16'(2 * i), {half[i+1], half[i]});
        hth_m_table_write(0, i, int'(half[i]));
        hth_m_table_write(0, i + 1, int'(half[i+1]));
      end
      env.dig.cfg[0].pattern = PAT_VECTOR;
      foreach (samples[i]) env.dig.cfg[0].vector.push_back(samples[i]);

      // Run one raw frame
      s.log2n = 12;
      s.raw = 1;
      s.hop = 4096;
      s.log2p = 12;
      s.fs_count = 16;
      s.tr_size = 4096;
      s.slot_log2 = 16;
      s.slot_count = 2;
      env.sb.keep_last = 1;
      env.configure(0, s);
      env.stream(0, 4096);
      env.wait_records(0, 1);
      rec = env.sb.last_record[0];
      tb_log::check(env.sb.matched[0] == 1, "sqnr: raw record differs from the model");
      if (rec.size() != 64 + 8 * 4096) begin
        tb_log::error($sformatf("sqnr: raw record of %0d bytes", rec.size()));
        return;
      end

      // Write the bins of the block and score them
      fd = $fopen(bins_path, "w");
      if (fd == 0) begin
        tb_log::error($sformatf("sqnr: cannot write %s", bins_path));
        return;
      end
      $fdisplay(fd, "# raw bins of the block, multitone stimulus");
      $fdisplay(fd, "bexp %0d", $signed({rec[17], rec[16]}));
      for (int k = 0; k < 4096; k++) begin
        int re = {rec[64+8*k+3], rec[64+8*k+2], rec[64+8*k+1], rec[64+8*k]};
        int im = {rec[68+8*k+3], rec[68+8*k+2], rec[68+8*k+1], rec[68+8*k]};
        $fdisplay(fd, "%0d %0d", re, im);
      end
      $fclose(fd);
      tb_log::info($sformatf("sqnr: bins written to %s, scoring them", bins_path));
      command = $sformatf("python3 dv/scripts/sqnr.py %s", bins_path);
      $fflush();
      rc = $system(command);
      tb_log::check(rc == 0, $sformatf("sqnr: '%s' exited with %0d", command, rc));
      env.disable_channel(0);
    endtask
  endclass

  // One channel at a sample every cycle, 4096 points, 50% overlap
  class test_rate extends tb_test;
    function new(tb_env env);
      super.new(env, "rate_80msps");
      tb_log::watchdog = 900_000;
    endfunction

    task automatic body();
      localparam int FRAMES = 200;
      int ch = 3;
      tb_setup s = new(ch);
      int unsigned samples;
      int unsigned waited = 0;
      bit [31:0] frame_drops, record_drops, sample_drops, frames;
      int unsigned lost;

      s.log2n = 12;
      s.hop = 2048;
      s.log2p = 10;
      s.detector = 0;
      s.trace_mode = 0;
      s.fs_base = 0;
      s.fs_count = 64;
      s.tr_base = 0;
      s.tr_size = 1024;
      s.slot_log2 = 12;
      s.slot_count = 32;
      env.load_window(0, 0, 12, 1);

      // Reserve the load the budget gives for this channel
      env.ch_write(ch, C_PERIOD, 2048);
      env.ch_write(ch, C_QUANTUM, budget_cost(12));
      env.ch_write(ch, C_RESERVE, 34);
      env.configure(ch, s);
      env.dig.cfg[ch].period = 1;
      env.dig.cfg[ch].gap_pct = 0;
      env.dig.cfg[ch].pattern = PAT_TONE;
      env.dig.cfg[ch].amplitude = 30000;
      env.dig.cfg[ch].noise = 16;
      samples = 4096 + (FRAMES - 1) * 2048;
      tb_log::info($sformatf("rate: streaming %0d samples, one a cycle", samples));
      env.dig.start(ch, samples);
      while ((env.dig.on[ch] || env.dig.busy(
          ch
      ) || env.sb.published[ch] < FRAMES) && waited < samples + 100000) begin
        env.sb.check_ring(ch);
        env.wait_cycles(256);
        waited += 256;
        if (waited % 32768 < 256)
          tb_log::info(
              $sformatf(
              "rate: %0d samples taken, %0d records", env.dig.accepted(ch), env.sb.published[ch]));
      end
      env.sb.check_ring(ch);
      env.read_counter(ch, C_FRAME_DROPS, frame_drops);
      env.read_counter(ch, C_RECORD_DROPS, record_drops);
      env.read_counter(ch, C_SAMPLE_DROPS, sample_drops);
      env.read_counter(ch, C_FRAMES, frames);
      lost = FRAMES - env.sb.published[ch];
      tb_log::info($sformatf(
                   "rate: %0d records, FRAMES %0d FRAME_DROPS %0d RECORD_DROPS %0d SAMPLE_DROPS %0d, %0d sequence gaps",
                   env.sb.published[ch],
                   frames,
                   frame_drops,
                   record_drops,
                   sample_drops,
                   env.sb.seq_gaps[ch]
                   ));
      tb_log::result("dropped_frames_80msps", $sformatf("%0d", lost), "frames", "0");
      tb_log::check(lost == 0, $sformatf("rate: %0d of %0d frames without a record", lost, FRAMES));
      tb_log::check_eq(frame_drops + record_drops, lost, "rate: FRAME_DROPS + RECORD_DROPS");
      tb_log::check_eq(env.sb.mismatched[ch], 0, "rate: records that differ from the model");
      env.disable_channel(ch);
    endtask
  endclass

  // AXI back-pressure, response delays and error responses on several channels
  class test_axi extends tb_test;
    function new(tb_env env);
      super.new(env, "axi_stress");
      tb_log::watchdog = 1_500_000;
    endfunction

    task automatic body();
      int chans[4] = '{0, 2, 5, 7};
      int sizes[4] = '{8, 9, 10, 8};
      int frames = 6;
      tb_setup s[4];
      int unsigned want[4];
      int unsigned total_want = 0;
      int unsigned waited = 0;

      env.mem.aw_stall_pct = 60;
      env.mem.w_stall_pct  = 50;
      env.mem.b_delay_max  = 40;
      env.mem.b_stall_pct  = 30;
      env.mem.error_at[2]  = 2'b10;
      env.mem.error_at[7]  = 2'b11;
      env.mem.error_at[19] = 2'b10;
      env.mem.error_at[44] = 2'b11;
      env.mem.error_at[45] = 2'b10;
      env.load_window(0, 0, 10, 2);
      env.load_window(1, 0, 9, 1);

      // Start four channels with their own partitions
      foreach (chans[i]) begin
        int ch = chans[i];
        s[i] = new(ch);
        s[i].log2n = sizes[i];
        s[i].hop = i == 1 ? 3 * (1 << sizes[i]) / 8 : (1 << sizes[i]) / 2;
        s[i].raw = i == 3;
        s[i].table_id = i % 2;
        s[i].log2p = sizes[i] - 2;
        s[i].detector = i % 3;
        s[i].trace_mode = i == 2 ? 3 : 0;
        s[i].fs_base = 8 * i;
        s[i].fs_count = 8;
        s[i].tr_base = 1024 * i;
        s[i].tr_size = 1024;
        s[i].slot_log2 = 12;
        s[i].slot_count = 8;
        env.configure(ch, s[i]);
        if (!env.dig.cfg[ch].randomize() with {
              period inside {[3 : 6]};
              gap_pct <= 15;
            })
          tb_log::error($sformatf("axi: digitizer settings of ch%0d did not randomize", ch));
        tb_log::info($sformatf(
                     "axi: ch%0d %s, period %0d, gaps %0d%%, pattern %s, stamps %s",
                     ch,
                     s[i].describe(),
                     env.dig.cfg[ch].period,
                     env.dig.cfg[ch].gap_pct,
                     env.dig.cfg[ch].pattern.name(),
                     env.dig.cfg[ch].stamp_mode.name()
                     ));
      end
      foreach (chans[i]) env.dig.start(chans[i], (1 << sizes[i]) + (frames - 1) * s[i].hop);

      // Stall every address for a while so data has to wait or run ahead
      env.wait_cycles(3000);
      tb_log::info("axi: holding AWREADY low for 3000 cycles");
      env.mem.hold_aw = 1;
      env.wait_cycles(3000);
      env.mem.hold_aw = 0;

      foreach (chans[i]) env.dig.wait_quiet(chans[i]);
      foreach (chans[i]) begin
        env.sb.track[chans[i]].advance();
        want[i] = env.sb.track[chans[i]].records_expected;
        total_want += want[i];
      end
      forever begin
        int unsigned got = 0;
        foreach (chans[i]) env.sb.check_ring(chans[i]);
        foreach (chans[i]) got += env.sb.published[chans[i]];
        if (got >= total_want || waited > 400000) break;
        env.wait_cycles(200);
        waited += 200;
      end

      // Compare the error counts with the injected responses
      foreach (chans[i]) begin
        int ch = chans[i];
        tb_log::check(env.sb.matched[ch] == want[i], $sformatf(
                      "ch%0d: %0d of %0d records matched", ch, env.sb.matched[ch], want[i]));
        expect_counter(ch, C_AXI_ERRORS, env.mem.errors_sent[ch], "AXI_ERRORS");
        expect_counter(ch, C_RECORDS, want[i], "RECORDS");
        expect_event(ch, EV_AXI_ERR, env.mem.errors_sent[ch] != 0, "AXI_ERR");
        env.apb.write_check(ch_addr(ch, C_EVENTS), 32'h1 << EV_AXI_ERR, 0, "EVENTS clear");
        expect_event(ch, EV_AXI_ERR, 0, "AXI_ERR after clear");
      end
      tb_log::check(env.mem.errors_sent_total == env.mem.error_at.num(), $sformatf(
                    "axi: %0d of %0d error responses sent, too few bursts",
                    env.mem.errors_sent_total,
                    env.mem.error_at.num()
                    ));
      tb_log::info($sformatf(
                   "axi: %0d bursts, %0d beats, at most %0d outstanding",
                   env.mem.bursts,
                   env.mem.beats,
                   env.mem.max_outstanding_seen
                   ));
      foreach (chans[i]) env.disable_channel(chans[i]);
    endtask
  endclass

  // Full ring: records dropped and counted, trace state kept up to date
  class test_ring_full extends tb_test;
    function new(tb_env env);
      super.new(env, "ring_full");
      tb_log::watchdog = 600_000;
    endfunction

    task automatic body();
      int ch = 5;
      tb_setup s = new(ch);
      bit [31:0] value;
      int unsigned drops;
      s.log2n = 8;
      s.hop = 256;
      s.log2p = 6;
      s.detector = 2;
      s.trace_mode = 1;
      s.avg_shift = 2;
      s.slot_log2 = 8;
      s.slot_count = 4;
      env.load_window(3, 10, 8, 1);
      s.table_id = 3;
      s.win_base = 10;
      env.sb.auto_poll = 0;
      env.configure(ch, s);
      env.apb.wr(ch_addr(ch, C_IRQ_EN), 32'h1 << EV_REC_DROP);
      env.dig.cfg[ch].period  = 2;
      env.dig.cfg[ch].pattern = PAT_TONE;

      // Fill the ring without consuming
      tb_log::info("ring_full: 12 frames into a ring of 4 slots, nothing consumed");
      env.stream(ch, 12 * 256);
      env.wait_cycles(20000);
      env.ch_read(ch, C_PROD_IDX, value);
      tb_log::check_eq(value, 3, "ring_full: PROD_IDX of a full ring");
      expect_counter(ch, C_RECORD_DROPS, 9, "RECORD_DROPS");
      expect_counter(ch, C_RECORDS, 3, "RECORDS");
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      expect_event(ch, EV_REC_DROP, 1, "REC_DROP");
      tb_log::check(env.ctl.cb.irq == 1, "ring_full: o_irq low with REC_DROP enabled");
      env.apb.read_check(R_IRQ_STATUS, 32'h1 << ch, '1, "IRQ_STATUS");

      // Clear the event and drain the ring
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h1 << EV_REC_DROP);
      env.wait_cycles(4);
      tb_log::check(env.ctl.cb.irq == 0, "ring_full: o_irq high after clearing REC_DROP");
      env.sb.check_ring(ch);
      tb_log::check_eq(env.sb.matched[ch], 3, "ring_full: records matched from the full ring");

      // Keep streaming with a consumer; the averages must include the dropped frames
      tb_log::info("ring_full: 6 more frames with the ring consumed");
      env.sb.auto_poll = 1;
      env.stream(ch, 6 * 256);
      env.wait_records(ch, 9);
      env.read_counter(ch, C_RECORD_DROPS, value);
      drops = value;
      tb_log::check_eq(drops, 9, "ring_full: RECORD_DROPS after the restart of consumption");
      tb_log::check_eq(env.sb.missing[ch], drops, "ring_full: frames missing from the ring");
      tb_log::check_eq(env.sb.matched[ch], 9, "ring_full: records matched");
      expect_event(ch, EV_REC_DROP, 0, "REC_DROP after the clear");
      env.disable_channel(ch);
    endtask
  endclass

  // Reset in mid-traffic on every port and an access in the first cycle after it
  class test_reset extends tb_test;
    function new(tb_env env);
      super.new(env, "reset");
      tb_log::watchdog = 1_000_000;
    endfunction

    // Release the reset with an APB read and a stream beat in the first cycle
    task automatic release_with_access(int discard_ch);
      bit [31:0] data;
      bit err;
      bit done;
      int unsigned bursts_before;
      env.ctl.cb.rst_n <= 0;
      repeat (6) @(env.ctl.cb);
      env.dig.abandon();
      env.dig.stop_all();
      hth_m_reset();
      env.sb.reset();
      env.mem.clear_regions();
      env.mem.aw_stall_pct = 0;
      env.mem.w_stall_pct = 0;
      bursts_before = env.mem.bursts;
      env.dig.start(discard_ch, 1);
      fork
        begin
          @(env.ctl.cb);
          env.ctl.cb.rst_n <= 1;
        end
        env.apb.xfer(0, R_ID, '0, 4'h0, data, err, done);
      join
      tb_log::check(
          done && !err && data == ID_VALUE, $sformatf(
          "reset: first-cycle read of ID gave 0x%08h, PSLVERR %0d, done %0d", data, err, done));
      env.dig.wait_quiet(discard_ch);
      env.wait_cycles(200);
      tb_log::check_eq(env.mem.bursts, bursts_before, "reset: bursts issued after the reset");
      expect_counter(discard_ch, C_DISCARDS, 1, "DISCARDS of the first-cycle beat");
      expect_event(discard_ch, EV_DISCARD, 1, "DISCARD");
    endtask

    task automatic check_reset_state();
      bit [31:0] value;
      env.apb.read_check(R_CH_STATE, 0, '1, "CH_STATE after reset");
      env.apb.read_check(R_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");
      for (int ch = 0; ch < 8; ch++) begin
        env.apb.read_check(ch_addr(ch, C_STATUS), 0, '1, "STATUS after reset");
        env.apb.read_check(ch_addr(ch, C_FFT_CFG), 32'h6, '1, "FFT_CFG after reset");
        env.apb.read_check(ch_addr(ch, C_COMMITTED), 32'h6, '1, "committed FFT_CFG after reset");
        env.apb.read_check(ch_addr(ch, C_RING_BASE), 0, '1, "RING_BASE after reset");
        env.apb.read_check(ch_addr(ch, C_PROD_IDX), 0, '1, "PROD_IDX after reset");
        env.apb.read_check(ch_addr(ch, C_RECORDS), 0, '1, "RECORDS after reset");
        env.apb.read_check(ch_addr(ch, C_FRAMES), 0, '1, "FRAMES after reset");
        env.apb.read_check(ch_addr(ch, C_ZOOM_COMMITTED), 0, '1, "committed ZOOM_CFG after reset");
        env.apb.read_check(ch_addr(ch, C_ZOOM_STATUS), 0, '1, "ZOOM_STATUS after reset");
        env.apb.read_check(ch_addr(ch, C_ZOOM_SATS), 0, '1, "ZOOM_SATS after reset");
      end
      tb_log::check(env.ctl.cb.irq == 0, "reset: o_irq high after reset");
    endtask

    task automatic start_traffic();
      tb_setup a = new(0);
      tb_setup b = new(1);
      tb_setup z = new(5);
      env.load_window(0, 0, 10, 1);
      a.log2n = 10;
      a.raw = 1;
      a.hop = 512;
      a.fs_base = 0;
      a.fs_count = 16;
      a.slot_log2 = 14;
      a.slot_count = 4;
      b.log2n = 8;
      b.hop = 128;
      b.log2p = 8;
      b.fs_base = 16;
      b.fs_count = 8;
      b.tr_base = 2048;
      b.tr_size = 256;
      b.slot_log2 = 10;
      b.slot_count = 4;
      env.configure(0, a);
      env.configure(1, b);
      env.apb.wr(ch_addr(1, C_IRQ_EN), 32'h7FF);
      env.dig.cfg[0].period = 2;
      env.dig.cfg[1].period = 2;
      env.dig.start(0);
      env.dig.start(1);

      // A zoomed channel keeps the zoom chain busy when the reset comes
      z.log2n = 7;
      z.hop = 128;
      z.log2p = 6;
      z.fs_base = 24;
      z.fs_count = 4;
      z.tr_base = 3072;
      z.tr_size = 128;
      z.slot_log2 = 9;
      z.slot_count = 4;
      env.ch_write(5, C_ZOOM_CFG, zoom_cfg_word(1, 3, 1));
      env.ch_write(5, C_ZOOM_FREQ, 32'h0800_0000);
      env.configure(5, z);
      env.dig.cfg[5].period = 1;
      env.dig.start(5);
    endtask

    task automatic body();
      for (int round = 0; round < 3; round++) begin
        int unsigned deadline;
        bit hit_apb = 0;
        bit hit_axi = 0;
        tb_log::info($sformatf("reset: round %0d, traffic on every port", round));
        env.mem.aw_stall_pct = 40;
        env.mem.w_stall_pct  = 40;
        env.mem.b_delay_max  = 30;
        start_traffic();

        // Wait for bursts in flight, then reset while APB reads run
        deadline = 60000;
        while (!(env.mem.outstanding >= 2 - round % 2 || (round == 2 && env.mem.w_open.size() != 0))
               && deadline != 0) begin
          env.wait_cycles(1);
          deadline--;
        end
        tb_log::check(deadline != 0, $sformatf("reset: round %0d saw no burst in flight", round));
        env.wait_cycles(round * 3);
        hit_axi = env.mem.outstanding != 0 || env.mem.w_open.size() != 0 || axi_active();
        fork
          begin
            bit [31:0] data;
            bit err;
            bit done = 1;
            while (done) begin
              env.apb.xfer(round == 1, ch_addr(1, C_IRQ_EN), 32'h0, 4'hF, data, err, done);
              if (!done) hit_apb = 1;
            end
          end
          begin
            env.wait_cycles(5 + round);
            release_with_access(2 + round);
          end
        join
        tb_log::check(hit_apb, "reset: no APB access was cut by the reset");
        tb_log::check(hit_axi, "reset: no AXI transfer was in flight at the reset");
        check_reset_state();

        // Check that the block works normally after the reset
        begin
          tb_setup c = new(4);
          c.log2n = 9;
          c.hop = 256;
          c.log2p = 7;
          c.slot_log2 = 9;
          c.detector = round;
          env.mem.aw_stall_pct = 20;
          env.mem.w_stall_pct = 20;
          env.load_window(2, 0, 9, 2);
          c.table_id = 2;
          run_frames(4, c, 4, 2);
        end
        env.reset();
      end
    endtask

    function bit axi_active();
      return env.axi_vif.awvalid || env.axi_vif.wvalid;
    endfunction
  endclass

  // Register map: reset values, access types, strobes, W1C, errors and interrupts
  class test_regs extends tb_test;
    bit with_drain;

    function new(tb_env env, bit with_drain);
      super.new(env, "registers");
      this.with_drain = with_drain;
      if (with_drain) name = "drain";
      tb_log::watchdog = 600_000;
    endfunction

    task automatic check_channel_reset(int ch);
      bit [7:0] offsets[$] = '{
          C_CTRL,
          C_STATUS,
          C_EVENTS,
          C_IRQ_EN,
          C_FS_PART,
          C_TR_PART,
          C_RING_BASE,
          C_RING_CFG,
          C_CAP_BASE,
          C_CAP_SIZE,
          C_RESERVE,
          C_PERIOD,
          C_QUANTUM,
          C_FFT_CFG,
          C_HOP,
          C_DET_CFG,
          C_TRIG_CFG,
          C_PRE,
          C_POST,
          8'h80,
          8'h84,
          8'h88,
          8'h8C,
          8'h90,
          8'h94,
          C_DISCARDS,
          C_SAMPLE_DROPS,
          C_FRAME_DROPS,
          C_RECORD_DROPS,
          C_AXI_ERRORS,
          C_RECORDS,
          C_TRIGGERS,
          C_FRAMES,
          C_PROD_IDX,
          C_CONS_IDX,
          C_ZOOM_CFG,
          C_ZOOM_FREQ,
          C_ZOOM_COMMITTED,
          8'hAC,
          C_ZOOM_SATS,
          C_ZOOM_STATUS
      };
      foreach (offsets[i]) begin
        bit [31:0] expected = 0;
        case (offsets[i])
          C_FFT_CFG, 8'h80: expected = 32'h6;
          C_HOP, 8'h84: expected = 64;
          C_DET_CFG, 8'h88: expected = 32'h3;
          default: expected = 0;
        endcase
        env.apb.read_check(ch_addr(ch, offsets[i]), expected, '1, $sformatf(
                           "ch%0d reset value of offset 0x%02h", ch, offsets[i]));
      end
    endtask

    // Write ones and zeros and read back the implemented bits
    task automatic check_rw(int ch, bit [7:0] offset, bit [31:0] mask, string name);
      bit [15:0] addr = ch_addr(ch, offset);
      bit [31:0] pattern = 32'hA5C3_5A3C;
      env.apb.write_check(addr, 32'hFFFF_FFFF, 0, name);
      env.apb.read_check(addr, mask, '1, {name, " after writing ones"});
      env.apb.write_check(addr, pattern, 0, name);
      env.apb.read_check(addr, pattern & mask, '1, {name, " after writing a pattern"});

      // Check that byte strobes are honoured
      env.apb.write_check(addr, 32'hFFFF_FFFF, 0, name, 4'b0100);
      env.apb.read_check(addr, (pattern | 32'h00FF_0000) & mask, '1, {name, " after a strobed write"
                         });
      env.apb.write_check(addr, 32'h0, 0, name);
      env.apb.read_check(addr, 0, '1, {name, " after writing zeros"});
    endtask

    task automatic check_ro(bit [15:0] addr, string name);
      bit [31:0] old_value;
      bit [31:0] err_unused;
      bit err;
      env.apb.rd(addr, old_value);
      env.apb.write(addr, ~old_value, err);
      env.apb.read_check(addr, old_value, '1, {name, " after a write to a read-only register"});
    endtask

    task automatic body();
      bit [31:0] value;
      bit err;
      tb_setup good;

      // Check the global registers
      tb_log::info("registers: global reset values and read-only fields");
      env.apb.read_check(R_ID, ID_VALUE, '1, "ID");
      env.apb.read_check(R_VERSION, VERSION_VALUE, '1, "VERSION");
      env.apb.read_check(R_CH_STATE, 0, '1, "CH_STATE");
      env.apb.read_check(R_IRQ_STATUS, 0, '1, "IRQ_STATUS");
      env.apb.read_check(R_ADM_USED, 0, '1, "ADM_USED");
      env.apb.read_check(R_ADM_LIMIT, ADM_LIMIT_VALUE, '1, "ADM_LIMIT");
      for (int log2n = 6; log2n <= 13; log2n++) begin
        bit [15:0] addr = R_COST + 16'(4 * (log2n - 6));
        int raw_unload = hth_m_unload(log2n, 1);
        env.apb.rd(addr, value);
        tb_log::check(value[14:0] == 15'(budget_cost(log2n)), $sformatf(
                      "COST for N=%0d: trace cost %0d, budget gives %0d",
                      1 << log2n,
                      value[14:0],
                      budget_cost(
                          log2n
                      )
                      ));
        tb_log::check(value[30:16] == 15'(budget_cost(log2n
                      ) + raw_unload - (1 << log2n) / 8) && value[15] == 0 && value[31] == 0,
                      $sformatf("COST for N=%0d: 0x%08h", 1 << log2n, value));
        check_ro(addr, "COST");
      end
      check_ro(R_ID, "ID");
      check_ro(R_VERSION, "VERSION");
      check_ro(R_ADM_LIMIT, "ADM_LIMIT");
      check_ro(R_CH_STATE, "CH_STATE");

      // Check every channel's reset values
      tb_log::info("registers: channel reset values");
      for (int ch = 0; ch < 8; ch++) check_channel_reset(ch);

      // Check the read-write fields
      tb_log::info("registers: read-write fields and strobes");
      for (int ch = 0; ch < 8; ch += 3) begin
        check_rw(ch, C_IRQ_EN, 32'h0000_FFFF, "IRQ_EN");
        check_rw(ch, C_FS_PART, 32'h0000_7F3F, "FS_PART");
        check_rw(ch, C_TR_PART, 32'h3FFF_1FFF, "TR_PART");
        check_rw(ch, C_RING_BASE, 32'hFFFF_FFFF, "RING_BASE");
        check_rw(ch, C_RING_CFG, 32'hFFFF_001F, "RING_CFG");
        check_rw(ch, C_CAP_BASE, 32'hFFFF_FFFF, "CAP_BASE");
        check_rw(ch, C_CAP_SIZE, 32'hFFFF_FFFF, "CAP_SIZE");
        check_rw(ch, C_FFT_CFG, 32'h003F_031F, "FFT_CFG shadow");
        check_rw(ch, C_HOP, 32'h0000_3FFF, "HOP shadow");
        check_rw(ch, C_DET_CFG, 32'h0000_F73F, "DET_CFG shadow");
        check_rw(ch, C_TRIG_CFG, 32'h0000_0001, "TRIG_CFG shadow");
        check_rw(ch, C_PRE, 32'h0000_7FFF, "PRE shadow");
        check_rw(ch, C_POST, 32'h0000_FFFF, "POST shadow");
        check_rw(ch, C_CONS_IDX, 32'h0000_FFFF, "CONS_IDX");
        check_rw(ch, C_ZOOM_CFG, 32'h0000_07F1, "ZOOM_CFG shadow");
        check_rw(ch, C_ZOOM_FREQ, 32'hFFFF_FFFF, "ZOOM_FREQ shadow");
        env.apb.read_check(ch_addr(ch, 8'h80), 32'h6, '1, "committed FFT_CFG old_value a commit");
        env.apb.read_check(ch_addr(ch, 8'h84), 64, '1, "committed HOP old_value a commit");
        env.apb.read_check(ch_addr(ch, C_ZOOM_COMMITTED), 0, '1, "committed ZOOM_CFG, no commit");
        env.apb.read_check(ch_addr(ch, 8'hAC), 0, '1, "committed ZOOM_FREQ, no commit");
        check_ro(ch_addr(ch, C_STATUS), "STATUS");
        check_ro(ch_addr(ch, C_RECORDS), "RECORDS");
        check_ro(ch_addr(ch, C_PROD_IDX), "PROD_IDX");
        check_ro(ch_addr(ch, 8'h80), "committed FFT_CFG");
        check_ro(ch_addr(ch, C_ZOOM_COMMITTED), "committed ZOOM_CFG");
        check_ro(ch_addr(ch, 8'hAC), "committed ZOOM_FREQ");
        check_ro(ch_addr(ch, C_ZOOM_SATS), "ZOOM_SATS");
        check_ro(ch_addr(ch, C_ZOOM_STATUS), "ZOOM_STATUS");

        // Reservation fields within the admission limit
        env.apb.write_check(ch_addr(ch, C_PERIOD), 32'hFFFF_FFFF, 0, "PERIOD");
        env.apb.read_check(ch_addr(ch, C_PERIOD), 32'h000F_FFFF, '1, "PERIOD after writing ones");
        env.apb.write_check(ch_addr(ch, C_QUANTUM), 32'hFFFF_FFFF, 0, "QUANTUM");
        env.apb.read_check(ch_addr(ch, C_QUANTUM), 32'h0000_FFFF, '1, "QUANTUM after writing ones");
        env.apb.write_check(ch_addr(ch, C_RESERVE), 32'hFFFF_F805, 0, "RESERVE");
        env.apb.read_check(ch_addr(ch, C_RESERVE), 32'h0000_0005, '1, "RESERVE after writing");
        env.apb.wr(ch_addr(ch, C_RESERVE), 0);
        env.apb.wr(ch_addr(ch, C_PERIOD), 0);
        env.apb.wr(ch_addr(ch, C_QUANTUM), 0);
        restore_shadow(ch);
      end

      check_unmapped();
      check_tables_read_zero();
      check_events_and_irq();
      check_bad_enables();
      check_bad_commits();
      check_running_errors();
      check_partition_commits();
    endtask

    task automatic restore_shadow(int ch);
      env.apb.wr(ch_addr(ch, C_FFT_CFG), 32'h6);
      env.apb.wr(ch_addr(ch, C_HOP), 64);
      env.apb.wr(ch_addr(ch, C_DET_CFG), 32'h3);
    endtask

    task automatic check_unmapped();
      bit [15:0] addrs[$] = '{
          16'h001C,
          16'h0040,
          16'h00FC,
          16'h0100,
          16'h0FFC,
          16'h1068,
          16'h107C,
          16'h11A4,
          16'h127C,
          16'h13A4,
          16'h14BC,
          16'h15BC,
          16'h16B8,
          16'h17A4,
          16'h1800,
          16'h2000,
          16'h3FFC,
          16'hC000,
          16'hFFFC
      };
      tb_log::info("registers: unmapped addresses");
      foreach (addrs[i]) begin
        env.apb.read_check(addrs[i], 0, '1, "unmapped address", 1);
        env.apb.write_check(addrs[i], 32'hFFFF_FFFF, 1, "to an unmapped address");
        env.apb.read_check(addrs[i], 0, '1, "unmapped address after a write", 1);
      end
    endtask

    task automatic check_tables_read_zero();
      tb_log::info("registers: table and mask words read as zero");
      env.apb.write_check(TABLE_BASE + 16'h3004, 32'h1234_5678, 0, "table 3 word");
      env.apb.read_check(TABLE_BASE + 16'h3004, 0, '1, "table word");
      env.apb.write_check(MASK_BASE + 16'h0010, 32'h8765_4321, 0, "mask word");
      env.apb.read_check(MASK_BASE + 16'h0010, 0, '1, "mask word");
      env.apb.read_check(16'h7FFC, 0, '1, "last table word");
      env.apb.read_check(16'hBFFC, 0, '1, "last mask word");
    endtask

    task automatic check_events_and_irq();
      int ch = 6;
      tb_log::info("registers: W1C events and the interrupt");
      env.stream(ch, 3);
      env.wait_cycles(10 + ZOOM_PASS_LAT + 1);
      expect_counter(ch, C_DISCARDS, 3, "DISCARDS");
      expect_event(ch, EV_DISCARD, 1, "DISCARD");
      tb_log::check(env.ctl.cb.irq == 0, "o_irq high with IRQ_EN clear");
      env.apb.read_check(R_IRQ_STATUS, 0, '1, "IRQ_STATUS with IRQ_EN clear");
      env.apb.wr(ch_addr(ch, C_IRQ_EN), 32'h1 << EV_DISCARD);
      env.wait_cycles(3);
      tb_log::check(env.ctl.cb.irq == 1, "o_irq low with DISCARD set and enabled");
      env.apb.read_check(R_IRQ_STATUS, 32'h1 << ch, '1, "IRQ_STATUS with DISCARD enabled");
      env.apb.wr(ch_addr(ch, C_EVENTS), ~(32'h1 << EV_DISCARD));
      expect_event(ch, EV_DISCARD, 1, "DISCARD after writing zero to it");
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h1 << EV_DISCARD);
      expect_event(ch, EV_DISCARD, 0, "DISCARD after writing one");
      env.wait_cycles(3);
      tb_log::check(env.ctl.cb.irq == 0, "o_irq high after clearing the event");
      env.apb.read_check(R_IRQ_STATUS, 0, '1, "IRQ_STATUS after clearing the event");

      // Set an event while the host clears it
      env.dig.cfg[ch].period = 1;
      env.dig.start(ch, 200);
      env.wait_cycles(40);
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h1 << EV_DISCARD);
      env.dig.wait_quiet(ch);
      env.wait_cycles(5 + ZOOM_PASS_LAT + 1);
      expect_event(ch, EV_DISCARD, 1, "DISCARD set by the block around a clear");
      expect_counter(ch, C_DISCARDS, 203, "DISCARDS after 200 more");
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.apb.wr(ch_addr(ch, C_IRQ_EN), 0);
    endtask

    function tb_setup good_setup(int ch);
      tb_setup s = new(ch);
      s.log2n = 9;
      s.hop = 256;
      s.log2p = 6;
      s.fs_base = 8 * ch;
      s.fs_count = 4;
      s.tr_base = 512 * ch;
      s.tr_size = 128;
      s.slot_log2 = 8;
      s.slot_count = 4;
      return s;
    endfunction

    // Try an enable of a setup with one bad field
    task automatic try_enable(int ch, tb_setup s, string what);
      bit [31:0] status;
      bit [31:0] events;
      tb_log::info($sformatf("registers: enable with %s", what));
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.configure(ch, s, 0, 0);
      env.ch_status(ch, status);
      tb_log::check(!status[ST_ENABLED], $sformatf("ch%0d enabled with %s", ch, what));
      env.ch_read(ch, C_EVENTS, events);
      tb_log::check(events[EV_CFG_ERR], $sformatf(
                    "ch%0d: no CFG_ERR for an enable with %s", ch, what));
      env.apb.read_check(R_CH_STATE, 32'h1 << 1, 32'hFF, $sformatf("CH_STATE after %s", what));
    endtask

    task automatic check_bad_enables();
      int ch = 4;
      tb_setup s;
      tb_setup other = good_setup(1);
      env.load_window(0, 0, 9, 1);
      env.configure(1, other);
      env.apb.read_check(R_CH_STATE, 32'h2, '1, "CH_STATE with channel 1 enabled");

      s = good_setup(ch);
      s.fs_count = 0;
      try_enable(ch, s, "FS_PART COUNT 0");
      s = good_setup(ch);
      s.fs_base = 62;
      s.fs_count = 4;
      try_enable(ch, s, "FS_PART past the frame store");
      s = good_setup(ch);
      s.fs_count = 0;
      s.log2n = 10;
      s.hop = 512;
      s.fs_count = 1;
      try_enable(ch, s, "a partition smaller than N");
      s = good_setup(ch);
      s.fs_base = 10;
      try_enable(ch, s, "a frame store partition overlapping channel 1");
      s = good_setup(ch);
      s.tr_base = 516;
      try_enable(ch, s, "TR_PART BASE not a multiple of 8");
      s = good_setup(ch);
      s.tr_base = 8160;
      s.tr_size = 64;
      try_enable(ch, s, "TR_PART past 8192 points");
      s = good_setup(ch);
      s.tr_size = 32;
      try_enable(ch, s, "TR_PART SIZE below P");
      s = good_setup(ch);
      s.tr_base = 512 + 64;
      try_enable(ch, s, "a trace partition overlapping channel 1");
      s = good_setup(ch);
      s.ring_base = 32'h1000_0020;
      try_enable(ch, s, "RING_BASE not a multiple of 64");
      s = good_setup(ch);
      s.cap_base = 32'h8000_0010;
      try_enable(ch, s, "CAP_BASE not a multiple of 64");
      s = good_setup(ch);
      s.slot_log2 = 5;
      try_enable(ch, s, "SLOT_LOG2 5");
      s = good_setup(ch);
      s.slot_log2 = 21;
      try_enable(ch, s, "SLOT_LOG2 21");
      s = good_setup(ch);
      s.slot_count = 1;
      try_enable(ch, s, "SLOT_COUNT 1");
      s = good_setup(ch);
      s.ring_base = 32'hFFFF_FC00;
      s.slot_count = 5;
      try_enable(ch, s, "a ring past 2^32");
      s = good_setup(ch);
      s.slot_log2 = 7;
      try_enable(ch, s, "a record larger than its slot");

      // Check that a good setup is still accepted
      s = good_setup(ch);
      env.configure(ch, s);
      env.apb.read_check(R_CH_STATE, 32'h12, 32'hFF, "CH_STATE with channels 1 and 4");
      env.disable_channel(ch);
      env.disable_channel(1);
    endtask

    // Try a commit of a shadow set with one bad field on a disabled channel
    task automatic try_commit(int ch, bit [31:0] fft, bit [31:0] hop, bit [31:0] det,
                              bit expect_refused, string what);
      bit err;
      bit [31:0] events;
      int model_ok;
      bit [31:0] old_value;
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.ch_read(ch, 8'h80, old_value);
      env.ch_write(ch, C_FFT_CFG, fft);
      env.ch_write(ch, C_HOP, hop);
      env.ch_write(ch, C_DET_CFG, det);
      model_ok = hth_m_commit(ch);
      tb_log::check(model_ok == !expect_refused, $sformatf(
                    "model %s a commit with %s", model_ok ? "accepts" : "refuses", what));
      env.apb.write(ch_addr(ch, C_CTRL), 32'h2, err);
      tb_log::check(err == expect_refused, $sformatf("commit with %s: PSLVERR %0d", what, err));
      env.ch_read(ch, C_EVENTS, events);
      tb_log::check(events[EV_CFG_ERR] == expect_refused, $sformatf(
                    "commit with %s: CFG_ERR %0d", what, events[EV_CFG_ERR]));
      env.apb.read_check(ch_addr(ch, 8'h80), expect_refused ? old_value : fft, '1, $sformatf(
                         "committed FFT_CFG after a commit with %s", what));
      env.apb.read_check(ch_addr(ch, C_CTRL), 0, 32'h2, "CTRL.COMMIT on a disabled channel");
    endtask

    task automatic check_bad_commits();
      int ch = 2;
      tb_log::info("registers: commits refused for their configuration");
      try_commit(ch, fft_cfg_word(5, 0, 0, 0), 16, det_cfg_word(3, 0, 0, 0), 1, "LOG2N 5");
      try_commit(ch, fft_cfg_word(14, 0, 0, 0), 8192, det_cfg_word(3, 0, 0, 0), 1, "LOG2N 14");
      try_commit(ch, fft_cfg_word(13, 0, 1, 0), 8192, det_cfg_word(3, 0, 0, 0), 1,
                 "LOG2N 13 on odd table 1");
      try_commit(ch, fft_cfg_word(13, 0, 2, 1), 8192, det_cfg_word(3, 0, 0, 0), 1,
                 "LOG2N 13 at WIN_BASE 1");
      try_commit(ch, fft_cfg_word(13, 0, 0, 0), 8192, det_cfg_word(13, 0, 0, 0), 1,
                 "LOG2N 13 with LOG2P 13");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 63, det_cfg_word(3, 0, 0, 0), 1, "HOP below N/4");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 257, det_cfg_word(3, 0, 0, 0), 1, "HOP above N");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 64, det_cfg_word(2, 0, 0, 0), 1, "LOG2P 2");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 64, det_cfg_word(9, 0, 0, 0), 1,
                 "LOG2P above LOG2N");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 64, det_cfg_word(3, 3, 0, 0), 1, "DETECTOR 3");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 64, det_cfg_word(3, 0, 5, 0), 1, "TRACE_MODE 5");
      try_commit(ch, fft_cfg_word(8, 0, 0, 0), 64, det_cfg_word(3, 0, 2, 9), 1,
                 "AVG_SHIFT 9 in block averaging");
      try_commit(ch, fft_cfg_word(8, 0, 0, 61), 64, det_cfg_word(3, 0, 0, 0), 1,
                 "WIN_BASE past the table");
      try_commit(ch, fft_cfg_word(12, 0, 0, 1), 4096, det_cfg_word(3, 0, 0, 0), 1,
                 "WIN_BASE 1 with 4096 points");
      try_commit(ch, fft_cfg_word(8, 0, 3, 60), 64, det_cfg_word(8, 2, 1, 9), 0,
                 "the largest base, AVG_SHIFT 9 in exponential averaging");
      try_commit(ch, fft_cfg_word(12, 1, 1, 0), 1024, det_cfg_word(12, 1, 4, 0), 0,
                 "4096 raw points");
      restore_shadow(ch);
    endtask

    // Errors that need an enabled channel
    task automatic check_running_errors();
      int ch = 3;
      tb_setup s = good_setup(ch);
      bit [31:0] value;
      bit [31:0] events;
      bit err;
      tb_log::info("registers: static writes, pending commits and table writes while enabled");
      s.table_id = 1;
      s.win_base = 4;
      env.load_window(1, 4, 9, 2);
      env.configure(ch, s);

      // Static fields refuse writes while enabled
      env.apb.write_check(ch_addr(ch, C_FS_PART), fs_part_word(40, 4), 1, "FS_PART while enabled");
      env.apb.read_check(ch_addr(ch, C_FS_PART), fs_part_word(s.fs_base, s.fs_count), '1,
                         "FS_PART after a refused write");
      env.apb.write_check(ch_addr(ch, C_RING_CFG), ring_cfg_word(9, 4), 1,
                          "RING_CFG while enabled");
      env.apb.write_check(ch_addr(ch, C_CAP_SIZE), 32'h100, 1, "CAP_SIZE while enabled");
      env.apb.read_check(ch_addr(ch, C_CAP_SIZE), 0, '1, "CAP_SIZE after a refused write");

      // A second enable of a running channel is harmless
      env.apb.read_check(R_CH_STATE, 32'h1 << ch, 32'hFF, "CH_STATE with channel 3");

      // Table entries in use refuse writes, others take them
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.apb.write_check(TABLE_BASE + 16'h1000 + 16'(2 * (128 + 6)), 32'h1111_2222, 1,
                          "to table 1 entries in use");
      expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR after a table write in use");
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.apb.write_check(TABLE_BASE + 16'h1000 + 16'(2 * 384), 32'h1111_2222, 0,
                          "to table 1 entries next to those in use");
      hth_m_table_write(1, 384, 32'h2222);
      hth_m_table_write(1, 385, 32'h1111);
      env.apb.write_check(TABLE_BASE + 16'h1000 + 16'(2 * 126), 32'h1111_2222, 0,
                          "to table 1 entries below those in use");
      hth_m_table_write(1, 126, 32'h2222);
      hth_m_table_write(1, 127, 32'h1111);
      env.apb.write_check(TABLE_BASE + 16'h0000 + 16'(2 * 130), 32'h3333_4444, 0, "to table 0");
      hth_m_table_write(0, 130, 32'h4444);
      hth_m_table_write(0, 131, 32'h3333);
      expect_event(ch, EV_CFG_ERR, 0, "CFG_ERR after table writes not in use");
      env.apb.write_check(MASK_BASE + 16'(2 * (512 * ch)), 32'hFFFF_FFFF, 0, "mask in use");
      hth_m_mask_write(512 * ch, 32'hFFFF);
      hth_m_mask_write(512 * ch + 1, 32'hFFFF);

      // A pending commit refuses shadow writes until the next frame start
      env.dig.cfg[ch].period = 2;
      env.stream(ch, 700);
      begin
        bit [ 7:0] offsets[$] = '{C_DET_CFG};
        bit [31:0] values [$] = '{det_cfg_word(6, 1, 0, 0)};
        env.commit_running(ch, offsets, values);
      end
      env.ch_read(ch, C_CTRL, value);
      tb_log::check(value[CTRL_COMMIT] && value[CTRL_ENABLE], $sformatf(
                    "CTRL 0x%0h while a commit is pending", value));
      env.ch_status(ch, value);
      tb_log::check(value[ST_COMMIT_PENDING], $sformatf(
                    "STATUS 0x%0h while a commit is pending", value));
      env.apb.write_check(ch_addr(ch, C_HOP), 300, 1, "HOP while a commit is pending");
      env.apb.write_check(ch_addr(ch, C_DET_CFG), det_cfg_word(5, 0, 0, 0), 1,
                          "DET_CFG while a commit is pending");
      env.apb.read_check(ch_addr(ch, C_DET_CFG), det_cfg_word(6, 1, 0, 0), '1,
                         "DET_CFG after a refused write");
      env.apb.read_check(ch_addr(ch, 8'h88), s.det_cfg(), '1, "committed DET_CFG while pending");
      env.stream(ch, 1024);
      env.wait_cycles(50);
      env.ch_status(ch, value);
      tb_log::check(!value[ST_COMMIT_PENDING], $sformatf(
                    "STATUS 0x%0h after the next frame start", value));
      env.apb.read_check(ch_addr(ch, 8'h88), det_cfg_word(6, 1, 0, 0), '1,
                         "committed DET_CFG after the frame start");
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);

      // A running commit that fails its checks changes nothing
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      begin
        bit [ 7:0] offsets[$] = '{C_HOP};
        bit [31:0] values [$] = '{32'd100};
        env.commit_running(ch, offsets, values, 1);
      end
      expect_event(ch, EV_CFG_ERR, 1, "CFG_ERR after a refused running commit");
      env.ch_status(ch, value);
      tb_log::check(!value[ST_COMMIT_PENDING], "commit pending after a refused commit");
      env.ch_write(ch, C_HOP, 256);
      if (with_drain) begin
        check_draining(ch, s);

        // Static fields take writes again once the drain is over
        env.apb.write_check(ch_addr(ch, C_FS_PART), fs_part_word(40, 4), 0,
                            "FS_PART after the drain");
      end
    endtask

    // Running commits to an N larger than the frame store partition, plain and armed
    task automatic check_partition_commits();
      int plain = 0;
      int armed_ch = 7;
      tb_setup p = good_setup(plain);
      tb_setup a = good_setup(armed_ch);
      int unsigned want;
      tb_log::info("registers: running commits to an N larger than the frame store partition");
      p.log2n = 8;
      p.hop = 256;
      p.log2p = 5;
      p.fs_base = 48;
      p.fs_count = 1;
      p.tr_base = 6144;
      p.tr_size = 64;
      p.slot_count = 16;
      a.log2n = 8;
      a.hop = 256;
      a.log2p = 5;
      a.fs_base = 49;
      a.fs_count = 1;
      a.tr_base = 6208;
      a.tr_size = 64;
      a.slot_count = 16;
      a.arm = 1;
      a.pre = 128;
      a.post = 64;
      a.cap_size = 64 + 16 * ((a.pre + a.post + 3) / 4);
      for (int j = 0; j < 32; j += 2) begin
        env.apb.wr(MASK_BASE + 16'(2 * (a.tr_base + j)), {16'hFFFF, 16'hFFFF});
        hth_m_mask_write(a.tr_base + j, 16'hFFFF);
        hth_m_mask_write(a.tr_base + j + 1, 16'hFFFF);
      end
      env.configure(plain, p);
      env.configure(armed_ch, a);
      env.dig.cfg[plain].period = 4;
      env.dig.cfg[armed_ch].period = 4;
      env.stream(plain, 512);
      env.stream(armed_ch, 512);

      // Refuse N = 1024 in a partition of 512 samples and keep the old set
      for (int k = 0; k < 2; k++) begin
        int ch = k == 0 ? plain : armed_ch;
        string what = ch == plain ? "plain channel" : "armed channel";
        bit [31:0] value;
        env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
        env.commit_running(ch, '{C_FFT_CFG, C_HOP}, '{fft_cfg_word(10, 0, 0, 0), 32'd1024}, 1);
        expect_event(ch, EV_CFG_ERR, 1, {"CFG_ERR after N = 1024 on the ", what});
        expect_event(ch, EV_ADM_REFUSED, 0, {"ADM_REFUSED after N = 1024 on the ", what});
        env.ch_status(ch, value);
        tb_log::check(!value[ST_COMMIT_PENDING] && value[ST_ENABLED], $sformatf(
                      "STATUS 0x%0h after N = 1024 on the %s", value, what));
        env.apb.read_check(ch_addr(ch, 8'h80), fft_cfg_word(8, 0, 0, 0), '1, {
                           "committed FFT_CFG after N = 1024 on the ", what});
        env.apb.read_check(ch_addr(ch, 8'h84), 256, '1, {
                           "committed HOP after N = 1024 on the ", what});
      end

      // Check that the old sets keep giving records with no drop
      env.stream(plain, 1024);
      env.stream(armed_ch, 1024);
      for (int k = 0; k < 2; k++) begin
        int ch = k == 0 ? plain : armed_ch;
        env.sb.track[ch].advance();
        want = env.sb.track[ch].records_expected;
        env.wait_records(ch, want);
        tb_log::check(env.sb.matched[ch] == want && env.sb.missing[ch] == 0, $sformatf(
                      "ch%0d: %0d of %0d records matched after the refused commit, %0d missing",
                      ch,
                      env.sb.matched[ch],
                      want,
                      env.sb.missing[ch]
                      ));
        expect_counter(ch, C_FRAMES, 6, "FRAMES after the refused commit");
        expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS after the refused commit");
        expect_counter(ch, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS after the refused commit");
      end

      // Accept N = 512 * COUNT, one frame at a time because the frame fills the partition
      env.apb.wr(ch_addr(plain, C_EVENTS), 32'h7FF);
      env.commit_running(plain, '{C_FFT_CFG, C_HOP}, '{fft_cfg_word(9, 0, 0, 0), 32'd512});
      expect_event(plain, EV_CFG_ERR, 0, "CFG_ERR after N = 512 in 512 samples");
      for (int frame = 0; frame < 2; frame++) begin
        env.stream(plain, 512);
        env.sb.track[plain].advance();
        env.wait_records(plain, env.sb.track[plain].records_expected);
      end
      env.apb.read_check(ch_addr(plain, 8'h80), fft_cfg_word(9, 0, 0, 0), '1,
                         "committed FFT_CFG after N = 512 in 512 samples");
      tb_log::check_eq(env.sb.track[plain].commits_applied, 1, "commits taken on the plain channel");
      tb_log::check_eq(env.sb.matched[plain], env.sb.track[plain].records_expected,
                       "records matched on the plain channel");
      expect_counter(plain, C_FRAMES, 8, "FRAMES after N = 512");
      expect_counter(plain, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS after N = 512");
      expect_counter(plain, C_FRAME_DROPS, 0, "FRAME_DROPS after N = 512");
      env.disable_channel(plain);
      env.disable_channel(armed_ch);
    endtask

    // Check errors while a channel drains with its records held back
    task automatic check_draining(int ch, tb_setup s);
      int other = 5;
      tb_setup overlap = good_setup(other);
      bit [31:0] status;
      bit [31:0] drops;
      int unsigned waited = 0;
      int unsigned started;
      tb_log::info("registers: static writes and enables while a channel drains");
      env.mem.hold_aw = 1;
      started = env.sb.track[ch].seq;
      env.stream(ch, 1100);
      env.sb.track[ch].advance();
      started = env.sb.track[ch].seq - started + 1;
      env.wait_cycles(3000);
      tb_log::info($sformatf(
                   "registers: disabling ch%0d with %0d of %0d records published and AWVALID %0d held",
                   ch,
                   env.sb.published[ch],
                   env.sb.track[ch].records_expected,
                   env.axi_vif.awvalid
                   ));
      env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
      hth_m_disable(ch);
      env.ch_status(ch, status);
      tb_log::check(status[ST_DRAINING] && !status[ST_ENABLED], $sformatf(
                    "STATUS 0x%0h after a disable with records held", status));
      env.apb.read_check(R_CH_STATE, 32'h1 << (8 + ch), 32'hFFFF, "CH_STATE while draining");
      env.apb.write_check(ch_addr(ch, C_FS_PART), fs_part_word(40, 4), 1, "FS_PART while draining");
      env.apb.write_check(ch_addr(ch, C_CTRL), 32'h1, 1, "an enable while draining");
      env.ch_status(ch, status);
      if (status[ST_ENABLED]) begin
        tb_log::error(
            "the enable was taken while draining, so the ring indices and counters restarted; later drain checks skipped");
        env.sb.active[ch] = 0;
        env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
        env.mem.hold_aw = 0;
        env.wait_cycles(20000);
        env.ch_status(ch, status);
        tb_log::check(!status[ST_DRAINING] && !status[ST_ENABLED], $sformatf(
                      "STATUS 0x%0h 20000 cycles after the second disable", status));
        return;
      end
      overlap.fs_base = s.fs_base;
      overlap.tr_base = 4096;
      try_enable(other, overlap, "the frame store partition of a draining channel");

      // Release the memory and wait for the drain to end
      env.mem.hold_aw = 0;
      do begin
        env.sb.check_ring(ch);
        env.ch_status(ch, status);
        env.wait_cycles(50);
        waited += 50;
      end while (status[ST_DRAINING] && waited < 200000);
      tb_log::check(!status[ST_DRAINING], "drain not over after the memory was released");
      hth_m_drained(ch);
      env.sb.check_ring(ch);
      env.sb.active[ch] = 0;
      env.read_counter(ch, C_FRAME_DROPS, drops);
      tb_log::check(drops >= 1 && env.sb.published[ch] >= 1, $sformatf(
                    "drain: FRAME_DROPS %0d, %0d records", drops, env.sb.published[ch]));
      tb_log::info(
          $sformatf(
          "registers: drain dropped %0d frames, published %0d records", drops, env.sb.published[ch]
          ));
    endtask
  endclass

  // Commits at frame starts with and without a change of grid
  class test_commit extends tb_test;
    function new(tb_env env);
      super.new(env, "commit");
      tb_log::watchdog = 1_500_000;
    endfunction

    task automatic commit(int ch, bit [7:0] offsets[$], bit [31:0] values[$], string what);
      bit [31:0] status;
      tb_log::info($sformatf("commit: %s at sample %0d", what, env.sb.track[ch].stream_len()));
      env.commit_running(ch, offsets, values);
      env.ch_status(ch, status);
      tb_log::check(status[ST_COMMIT_PENDING], $sformatf(
                    "commit: %s not pending old_value the next frame start", what));
    endtask

    task automatic body();
      int ch = 1;
      tb_setup s = new(ch);
      bit [31:0] value;
      int unsigned want;
      s.log2n = 9;
      s.hop = 256;
      s.log2p = 6;
      s.detector = 0;
      s.trace_mode = 0;
      s.table_id = 0;
      s.slot_log2 = 14;
      s.slot_count = 6;
      s.fs_count = 16;
      env.load_window(0, 0, 10, 1);
      env.load_window(2, 16, 10, 2);
      env.load_window(3, 0, 9, 3);
      env.configure(ch, s);
      env.dig.cfg[ch].period = 3;
      env.dig.cfg[ch].pattern = PAT_TONE;
      env.dig.cfg[ch].noise = 20;
      env.dig.cfg[ch].stamp_mode = TS_CHANNEL;
      env.dig.cfg[ch].stamp_base = 64'h0123_4567_89AB_CDEF;
      env.stream(ch, 1000);
      commit(ch, '{C_DET_CFG}, '{det_cfg_word(7, 2, 1, 2)}, "detector and trace mode");
      env.stream(ch, 1300);
      commit(ch, '{C_FFT_CFG}, '{fft_cfg_word(9, 0, 3, 0)}, "window table");
      env.stream(ch, 901);
      commit(ch, '{C_HOP}, '{32'd384}, "HOP");
      env.stream(ch, 1777);
      commit(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG},
             '{fft_cfg_word(10, 0, 2, 16), 32'd300, det_cfg_word(8, 0, 3, 0)}, "N and HOP");
      env.stream(ch, 2500);
      commit(ch, '{C_FFT_CFG, C_HOP}, '{fft_cfg_word(10, 1, 0, 0), 32'd1024}, "raw records");
      env.stream(ch, 3000);
      commit(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG},
             '{fft_cfg_word(9, 0, 0, 0), 32'd128, det_cfg_word(5, 2, 2, 1)}, "block average");
      env.stream(ch, 1500);

      // Restart the trace, taken like a commit by the next frame start
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);
      env.wait_cycles(2000);
      begin
        tb_cfg_event e = new();
        e.at = env.sb.track[ch].stream_len();
        e.restart = 1;
        tb_log::info($sformatf("commit: trace restart at sample %0d", e.at));
        env.apb.wr(ch_addr(ch, C_CTRL), 32'h5);
        env.apb.read_check(ch_addr(ch, C_CTRL), 32'h1, 32'h7, "CTRL after RESTART");
        env.sb.track[ch].events.push_back(e);
      end
      env.stream(ch, 1200);

      // Check that every frame of the new grids gave a record with no gap
      env.sb.track[ch].advance();
      want = env.sb.track[ch].records_expected;
      env.wait_records(ch, want);
      tb_log::check_eq(env.sb.track[ch].commits_applied, 6, "commit: commits taken");
      tb_log::check_eq(env.sb.missing[ch], 0, "commit: records missing");
      tb_log::check_eq(env.sb.matched[ch], want, "commit: records matched");
      expect_counter(ch, C_FRAMES, env.sb.track[ch].seq, "FRAMES");
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      env.apb.read_check(ch_addr(ch, 8'h84), 128, '1, "committed HOP at the end");
      env.disable_channel(ch);
    endtask
  endclass

  // Mask trigger: hit and fired flags, events, capture record and re-arming
  class test_trigger extends tb_test;
    bit with_capture;

    function new(tb_env env, bit with_capture);
      super.new(env, "trigger");
      this.with_capture = with_capture;
      if (with_capture) name = "capture";
      tb_log::watchdog = 600_000;
    endfunction

    // Stream whole frames of one pattern and wait for their records
    task automatic frames(int ch, int count, tb_pattern_e pattern, int amplitude);
      env.dig.cfg[ch].pattern   = pattern;
      env.dig.cfg[ch].amplitude = amplitude;
      env.stream(ch, count * 256);
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);
    endtask

    // Compare the capture record at the start of the window with the model
    task automatic check_capture(int ch, tb_setup s, int pre, int post);
      int unsigned start = env.sb.track[ch].base + env.sb.track[ch].fired_start - pre;
      int length;
      int unsigned bad = 0;
      int unsigned waited = 0;
      bit [31:0] events;
      do begin
        env.wait_cycles(100);
        waited += 100;
        env.ch_read(ch, C_EVENTS, events);
      end while (!events[EV_CAP_DONE] && waited < 50000);
      tb_log::check(events[EV_CAP_DONE], $sformatf("ch%0d: no CAP_DONE, EVENTS 0x%03h", ch, events
                    ));
      tb_log::check(!events[EV_CAP_SKIPPED], "trigger: capture skipped");
      for (int i = 0; i < pre + post; i++)
        hth_m_capture_sample(ch, i, int'(env.dig.data[ch][start+i]));
      length = hth_m_capture_run(ch, pre + post, 0);
      for (int i = 0; i < length; i++) begin
        bit [7:0] seen = env.mem.read_byte(s.cap_base + i);
        bit [7:0] expected = 8'(hth_m_cap_byte(ch, i));
        if (seen != expected) begin
          bad++;
          if (bad <= 8)
            tb_log::info($sformatf(
                         "  ch%0d capture byte %0d (%s): 0x%02h, expected 0x%02h",
                         ch,
                         i,
                         tb_sb::field_of(
                             i
                         ),
                         seen,
                         expected
                         ));
        end
      end
      tb_log::check(bad == 0, $sformatf(
                    "ch%0d: %0d of %0d capture record bytes differ", ch, bad, length));
      tb_log::info($sformatf(
                   "trigger: capture record of %0d bytes for frame %0d compared",
                   length,
                   env.sb.track[ch].fired_seq
                   ));
      env.mem.poison(s.cap_base, s.cap_size);
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
    endtask

    task automatic body();
      int ch = 2;
      int pre = 300;
      int post = 500;
      tb_setup s = new(ch);
      bit [31:0] status;
      s.log2n = 8;
      s.hop = 256;
      s.log2p = 5;
      s.detector = 0;
      s.tr_base = 256;
      s.tr_size = 64;
      s.cap_size = 4096;
      s.slot_log2 = 7;
      s.slot_count = 8;
      env.load_window(1, 2, 8, 1);
      s.table_id = 1;
      s.win_base = 2;

      // Set a mask of 100 dB on the channel's points
      for (int j = 0; j < 32; j += 2) begin
        env.apb.wr(MASK_BASE + 16'(2 * (s.tr_base + j)), {16'd6400, 16'd6400});
        hth_m_mask_write(s.tr_base + j, 6400);
        hth_m_mask_write(s.tr_base + j + 1, 6400);
      end
      s.arm  = 1;
      s.pre  = pre;
      s.post = post;
      env.configure(ch, s);
      env.mem.poison(s.cap_base, s.cap_size);
      env.ch_status(ch, status);
      tb_log::check(status[ST_ARMED] && !status[ST_FIRED], $sformatf(
                    "trigger: STATUS 0x%0h after enabling an armed channel", status));
      env.dig.cfg[ch].period = 2;
      env.dig.cfg[ch].tone_milli = 203;

      // Stay below the mask, then cross it
      tb_log::info("trigger: four quiet frames, then a tone above the mask");
      frames(ch, 4, PAT_RANDOM, 50);
      tb_log::check_eq(env.sb.track[ch].firings, 0, "trigger: model firings on quiet frames");
      expect_counter(ch, C_TRIGGERS, 0, "TRIGGERS before the tone");
      frames(ch, 5, PAT_TONE, 20000);
      tb_log::check_eq(env.sb.track[ch].firings, 1, "trigger: model firings on the tone");
      expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS after the tone");
      expect_event(ch, EV_TRIGGER, 1, "TRIGGER");
      env.ch_status(ch, status);
      tb_log::check(status[ST_FIRED] && !status[ST_ARMED], $sformatf(
                    "trigger: STATUS 0x%0h after firing", status));
      if (with_capture) check_capture(ch, s, pre, post);

      // Re-arm with a commit and fire again
      tb_log::info("trigger: re-arm with a commit and fire again");
      frames(ch, 2, PAT_RANDOM, 50);
      env.commit_running(ch, '{C_POST}, '{32'd200});
      frames(ch, 2, PAT_RANDOM, 50);
      env.ch_status(ch, status);
      tb_log::check(status[ST_ARMED] && !status[ST_FIRED], $sformatf(
                    "trigger: STATUS 0x%0h after the commit", status));
      frames(ch, 3, PAT_TONE, 15000);
      tb_log::check_eq(env.sb.track[ch].firings, 2, "trigger: model firings after re-arming");
      expect_counter(ch, C_TRIGGERS, 2, "TRIGGERS after re-arming");
      if (with_capture) check_capture(ch, s, pre, 200);
      env.disable_channel(ch);
      tb_log::check_eq(env.sb.missing[ch] + env.sb.mismatched[ch], 0,
                       "trigger: records missing or different");
    endtask
  endclass

  // All eight channels at once with different sizes and rates
  class test_eight_channels extends tb_test;
    function new(tb_env env);
      super.new(env, "eight_channels");
      tb_log::watchdog = 1_500_000;
    endfunction

    task automatic body();
      int sizes[8] = '{12, 6, 11, 7, 10, 8, 9, 8};
      int granules[8] = '{16, 4, 8, 8, 8, 8, 8, 4};
      int frames[8] = '{3, 12, 4, 10, 5, 8, 6, 8};
      int base = 0;
      tb_setup s[8];
      int unsigned want[8];
      int unsigned total_want = 0;
      int unsigned waited = 0;
      env.load_window(0, 0, 12, 1);
      env.load_window(1, 0, 11, 2);
      env.load_window(2, 0, 11, 0);
      env.load_window(3, 0, 9, 3);
      for (int ch = 0; ch < 8; ch++) begin
        s[ch] = new(ch);
        s[ch].log2n = sizes[ch];
        s[ch].hop = ch % 2 ? (1 << sizes[ch]) / 2 : (1 << sizes[ch]) * 3 / 4;
        s[ch].raw = ch == 7;
        s[ch].table_id = ch % 4;
        s[ch].log2p = sizes[ch] > 8 ? 8 : sizes[ch] - 1;
        s[ch].detector = ch % 3;
        s[ch].trace_mode = ch % 5;
        s[ch].avg_shift = s[ch].trace_mode == 2 ? 1 : (s[ch].trace_mode == 1 ? 3 : 0);
        s[ch].fs_base = base;
        s[ch].fs_count = granules[ch];
        base += granules[ch];
        s[ch].tr_base = 1024 * ch;
        s[ch].tr_size = 256;
        s[ch].slot_log2 = s[ch].raw ? 12 : 10;
        s[ch].slot_count = 6;
        env.configure(ch, s[ch]);
        env.dig.cfg[ch].period = 8;
        env.dig.cfg[ch].gap_pct = 5;
        env.dig.cfg[ch].pattern = tb_pattern_e'(ch % 4);
        env.dig.cfg[ch].pattern = env.dig.cfg[ch].pattern == PAT_VECTOR ? PAT_TONE :
            env.dig.cfg[ch].pattern;
        env.dig.cfg[ch].tone_milli = 17 + 41 * ch;
        env.dig.cfg[ch].stamp_mode = ch % 3 == 0 ? TS_CHANNEL : TS_GLOBAL;
        env.dig.cfg[ch].stamp_base = 64'h1000 * ch;
        tb_log::info($sformatf("eight: ch%0d %s", ch, s[ch].describe()));
      end
      for (int ch = 0; ch < 8; ch++)
        env.dig.start(ch, (1 << sizes[ch]) + (frames[ch] - 1) * s[ch].hop);
      for (int ch = 0; ch < 8; ch++) env.dig.wait_quiet(ch);
      for (int ch = 0; ch < 8; ch++) begin
        env.sb.track[ch].advance();
        want[ch] = env.sb.track[ch].records_expected;
        total_want += want[ch];
      end
      forever begin
        int unsigned got = 0;
        for (int ch = 0; ch < 8; ch++) got += env.sb.published[ch];
        if (got >= total_want || waited > 400000) break;
        env.wait_cycles(500);
        waited += 500;
      end
      for (int ch = 0; ch < 8; ch++) begin
        tb_log::check(env.sb.matched[ch] == want[ch], $sformatf(
                      "ch%0d: %0d of %0d records matched", ch, env.sb.matched[ch], want[ch]));
        expect_counter(ch, C_FRAMES, frames[ch], "FRAMES");
        expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
        expect_counter(ch, C_RECORDS, want[ch], "RECORDS");
      end
      env.apb.read_check(R_CH_STATE, 32'hFF, '1, "CH_STATE with every channel enabled");
      for (int ch = 0; ch < 8; ch++) env.disable_channel(ch);
      env.apb.read_check(R_CH_STATE, 32'h0, '1, "CH_STATE after every drain");
    endtask
  endclass

  // Coefficient tables kept apart: load all four, then use each in full
  class test_tables extends tb_test;
    function new(tb_env env);
      super.new(env, "tables");
      tb_log::watchdog = 600_000;
    endfunction

    task automatic body();
      tb_log::info("tables: loading all 2048 entries of every table with random values");
      for (int t = 0; t < 4; t++) env.load_window(t, 0, 12, 3);
      for (int t = 0; t < 4; t++) begin
        tb_setup s = new(t);
        s.log2n = 12;
        s.hop = 4096;
        s.raw = 1;
        s.table_id = t;
        s.fs_base = 0;
        s.fs_count = 16;
        s.slot_log2 = 16;
        s.slot_count = 2;
        env.dig.cfg[t].pattern = PAT_RANDOM;
        env.dig.cfg[t].amplitude = 30000;
        tb_log::info($sformatf("tables: raw 4096-point frame through table %0d", t));
        run_frames(t, s, 1, 1);
      end

      // Use the last 32 entries of each table with a small frame
      for (int t = 0; t < 4; t++) begin
        tb_setup s = new(t);
        s.log2n = 6;
        s.hop = 64;
        s.raw = 1;
        s.table_id = t;
        s.win_base = 63;
        s.log2p = 6;
        s.fs_base = 0;
        s.fs_count = 2;
        s.slot_log2 = 10;
        s.slot_count = 4;
        tb_log::info($sformatf("tables: 64-point frames through the top of table %0d", t));
        run_frames(t, s, 2, 1);
      end
    endtask
  endclass

  // Shared steps of the corner, isolation, drop and refused-commit tests
  class tb_corner_base extends tb_test;
    int unsigned ring_cons[8];
    int ring_log2[8];
    int ring_count[8];
    bit [31:0] ring_addr[8];

    function new(tb_env env, string name);
      super.new(env, name);
    endfunction

    // Read a little-endian field of a record in memory
    function longint unsigned field(bit [31:0] addr, int offset, int bytes);
      longint unsigned value = 0;
      for (int i = bytes - 1; i >= 0; i--)
      value = (value << 8) | env.mem.read_byte(addr + offset + i);
      return value;
    endfunction

    // Compare a record in memory with the model's last record
    function int unsigned compare_model(int ch, bit [31:0] addr, bit [15:0] flag_ignore,
                                        string what);
      int length = hth_m_rec_len(ch);
      int unsigned bad = 0;
      int unsigned seen_len = 64 + int'(field(addr, 20, 4));
      tb_log::check(seen_len == length, $sformatf(
                    "%s: record of %0d bytes, expected %0d", what, seen_len, length));
      for (int i = 0; i < length; i++) begin
        bit [7:0] seen = env.mem.read_byte(addr + i);
        bit [7:0] expected = 8'(hth_m_rec_byte(ch, i));
        if (i == 18) begin
          seen &= ~flag_ignore[7:0];
          expected &= ~flag_ignore[7:0];
        end
        if (i == 19) begin
          seen &= ~flag_ignore[15:8];
          expected &= ~flag_ignore[15:8];
        end
        if (seen != expected) begin
          bad++;
          if (bad <= 6)
            tb_log::info($sformatf(
                         "  %s byte %0d (%s): 0x%02h, expected 0x%02h",
                         what,
                         i,
                         tb_sb::field_of(
                             i
                         ),
                         seen,
                         expected
                         ));
        end
      end
      tb_log::check(bad == 0, $sformatf("%s: %0d of %0d bytes differ", what, bad, length));
      return bad;
    endfunction

    // Follow a ring by hand instead of through the scoreboard
    function void own_ring(int ch, tb_setup s);
      env.sb.active[ch] = 0;
      ring_cons[ch] = 0;
      ring_log2[ch] = s.slot_log2;
      ring_count[ch] = s.slot_count;
      ring_addr[ch] = s.ring_base;
    endfunction

    task automatic take_records(int ch, output bit [31:0] addrs[$]);
      bit [31:0] prod;
      addrs.delete();
      env.ch_read(ch, C_PROD_IDX, prod);
      if (int'(prod[15:0]) >= ring_count[ch]) begin
        tb_log::error(
            $sformatf(
            "ch%0d: PROD_IDX %0d outside a ring of %0d slots", ch, prod[15:0], ring_count[ch]));
        return;
      end
      while (ring_cons[ch] != prod[15:0]) begin
        addrs.push_back(ring_addr[ch] + (ring_cons[ch] << ring_log2[ch]));
        ring_cons[ch] = (ring_cons[ch] + 1) % ring_count[ch];
      end
    endtask

    task automatic release_records(int ch, bit [31:0] addrs[$]);
      if (addrs.size() == 0) return;
      foreach (addrs[i]) env.mem.poison(addrs[i], 1 << ring_log2[ch]);
      env.apb.wr(ch_addr(ch, C_CONS_IDX), ring_cons[ch]);
    endtask

    // Wait until a channel's frame and record counters stop moving
    task automatic wait_settled(int ch, int unsigned limit = 200000);
      bit [31:0] now[3];
      bit [31:0] previous[3];
      int unsigned waited = 0;
      foreach (previous[i]) previous[i] = '1;
      forever begin
        env.read_counter(ch, C_FRAMES, now[0]);
        env.read_counter(ch, C_RECORDS, now[1]);
        env.read_counter(ch, C_FRAME_DROPS, now[2]);
        if (now == previous) break;
        previous = now;
        if (waited >= limit) begin
          tb_log::error($sformatf("ch%0d: counters still moving after %0d cycles", ch, waited));
          break;
        end
        env.wait_cycles(2000);
        waited += 2000;
      end
    endtask

    // Check the counters and records of a channel that ran without loss
    task automatic expect_lossless(int ch, string what);
      env.sb.track[ch].advance();
      expect_counter(ch, C_FRAMES, env.sb.track[ch].frames_run, "FRAMES");
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      expect_counter(ch, C_RECORD_DROPS, 0, "RECORD_DROPS");
      tb_log::check_eq(env.sb.missing[ch], 0, $sformatf("%s: ch%0d records missing", what, ch));
      tb_log::check_eq(env.sb.seq_gaps[ch],
                       env.sb.track[ch].frames_run - env.sb.track[ch].records_expected, $sformatf(
                       "%s: ch%0d frames without a record of their own", what, ch));
      tb_log::check_eq(env.sb.matched[ch], env.sb.track[ch].records_expected, $sformatf(
                       "%s: ch%0d records matched", what, ch));
      tb_log::info($sformatf(
                   "%s: ch%0d %0d frames, %0d of %0d records matched",
                   what,
                   ch,
                   env.sb.track[ch].frames_run,
                   env.sb.matched[ch],
                   env.sb.track[ch].records_expected
                   ));
    endtask
  endclass

  // Corner cases: alternating stage counts, commit on the firing frame, growth, 64-point load
  class test_corners extends tb_corner_base;
    function new(tb_env env);
      super.new(env, "corners");
      tb_log::watchdog = 1_500_000;
    endfunction

    task automatic body();
      tb_log::info("corners: loading windows");
      env.load_window(0, 0, 12, 1);
      env.load_window(1, 0, 10, 2);
      env.load_window(2, 0, 12, 0);
      env.load_window(3, 0, 6, 1);
      env.load_window(3, 8, 8, 1);
      alternate_sizes();
      commit_on_firing_frame();
      square_growth();
      eight_at_budget();
    endtask

    // Commit a new size after every frame of channel 0 while channel 1 runs
    task automatic alternate_sizes();
      tb_setup s0 = new(0);
      tb_setup s1 = new(1);
      bit [31:0] fft[$];
      bit [31:0] det[$];
      int sizes[$];
      s0.log2n = 12;
      s0.hop = 4096;
      s0.log2p = 10;
      s0.fs_base = 0;
      s0.fs_count = 16;
      s0.tr_base = 0;
      s0.tr_size = 1024;
      s0.slot_log2 = 12;
      s0.slot_count = 4;
      s1.log2n = 10;
      s1.hop = 512;
      s1.table_id = 1;
      s1.log2p = 8;
      s1.detector = 2;
      s1.trace_mode = 1;
      s1.avg_shift = 3;
      s1.fs_base = 16;
      s1.fs_count = 4;
      s1.tr_base = 1024;
      s1.tr_size = 256;
      s1.slot_log2 = 10;
      s1.slot_count = 8;
      env.configure(0, s0);
      env.configure(1, s1);
      env.dig.cfg[0].period = 2;
      env.dig.cfg[0].pattern = PAT_TONE;
      env.dig.cfg[0].tone_milli = 111;
      env.dig.cfg[0].noise = 30;
      env.dig.cfg[1].period = 5;
      env.dig.cfg[1].pattern = PAT_RANDOM;
      env.dig.start(1);

      // Alternate 4096 and 64 points, then 512 and 256 points
      for (int i = 0; i < 3; i++) begin
        sizes.push_back(12);
        fft.push_back(fft_cfg_word(12, 0, 0, 0));
        det.push_back(det_cfg_word(10, 0, 0, 0));
        sizes.push_back(6);
        fft.push_back(fft_cfg_word(6, 1, 3, 0));
        det.push_back(det_cfg_word(6, 0, 0, 0));
      end
      for (int i = 0; i < 3; i++) begin
        sizes.push_back(9);
        fft.push_back(fft_cfg_word(9, 0, 1, 0));
        det.push_back(det_cfg_word(7, 2, 3, 0));
        sizes.push_back(8);
        fft.push_back(fft_cfg_word(8, 0, 1, 0));
        det.push_back(det_cfg_word(7, 1, 3, 0));
      end
      tb_log::info(
          "corners: ch0 alternates N = 4096 and 64, then 512 and 256, a commit every frame");
      foreach (sizes[i]) begin
        env.stream(0, 1 << sizes[i]);
        if (i + 1 < sizes.size())
          env.commit_running(0, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                             '{fft[i+1], 32'(1 << sizes[i+1]), det[i+1]});
      end
      env.dig.stop(1);
      env.dig.wait_quiet(1);
      for (int ch = 0; ch < 2; ch++) begin
        env.sb.track[ch].advance();
        env.wait_records(ch, env.sb.track[ch].records_expected);
      end
      tb_log::check_eq(env.sb.track[0].commits_applied, sizes.size() - 1, "corners: commits taken");
      expect_lossless(0, "alternate");
      expect_lossless(1, "alternate");
      env.disable_channel(0);
      env.disable_channel(1);
    endtask

    // A commit pending while the frame that fires the trigger is compared
    task automatic commit_on_firing_frame();
      int ch = 2;
      tb_setup s = new(ch);
      bit [31:0] status;
      bit [31:0] value;
      int unsigned fire_seq;
      tb_bytes_t rec;
      s.log2n = 8;
      s.hop = 256;
      s.log2p = 5;
      s.table_id = 3;
      s.win_base = 8;
      s.tr_base = 2048;
      s.tr_size = 64;
      s.slot_log2 = 8;
      s.slot_count = 8;
      s.fs_base = 32;
      s.fs_count = 2;
      s.arm = 1;
      s.cap_size = 4096;
      for (int j = 0; j < 64; j += 2) begin
        env.apb.wr(MASK_BASE + 16'(2 * (s.tr_base + j)), {16'd6400, 16'd6400});
        hth_m_mask_write(s.tr_base + j, 6400);
        hth_m_mask_write(s.tr_base + j + 1, 6400);
      end
      env.configure(ch, s);
      env.sb.keep_last = 1;
      env.dig.cfg[ch].period = 2;
      env.dig.cfg[ch].tone_milli = 203;
      env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 50;
      tb_log::info(
          "corners: three quiet frames, then a loud frame with a commit written inside it");
      env.stream(ch, 3 * 256);
      env.dig.cfg[ch].pattern   = PAT_TONE;
      env.dig.cfg[ch].amplitude = 20000;
      env.stream(ch, 128);
      fire_seq = 3;
      env.commit_running(ch, '{C_DET_CFG}, '{det_cfg_word(6, 1, 0, 0)});
      env.ch_status(ch, status);
      tb_log::check(status[ST_COMMIT_PENDING] && status[ST_ARMED], $sformatf(
                    "corners: STATUS 0x%0h after the commit inside the loud frame", status));
      env.stream(ch, 128);
      env.sb.track[ch].advance();
      env.wait_records(ch, 4);
      tb_log::check(env.sb.track[ch].fired_seq == fire_seq, $sformatf(
                    "corners: model fired on frame %0d, expected frame %0d",
                    env.sb.track[ch].fired_seq,
                    fire_seq
                    ));
      rec = env.sb.last_record[ch];
      if (rec.size() >= 64) begin
        tb_log::check(rec[18][3] == 1, "corners: firing record without the fired flag");
        tb_log::check_eq(rec[3], 5, "corners: log2P of the firing record (old configuration)");
        tb_log::check_eq(rec[24], 0, "corners: detector of the firing record (old configuration)");
      end else tb_log::error("corners: no firing record kept");
      env.ch_status(ch, status);
      tb_log::check(
          status[ST_FIRED] && status[ST_COMMIT_PENDING], $sformatf(
          "corners: STATUS 0x%0h after the firing frame, FIRED and COMMIT_PENDING expected", status
          ));
      expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS after the firing frame");
      env.ch_read(ch, 8'h88, value);
      tb_log::check_eq(value, det_cfg_word(5, 0, 0, 0),
                       "corners: committed DET_CFG before the next frame");

      // The next frame start takes the commit and clears FIRED
      env.dig.cfg[ch].pattern   = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 50;
      env.stream(ch, 16);
      env.ch_status(ch, status);
      tb_log::check(
          !status[ST_FIRED] && !status[ST_COMMIT_PENDING] && status[ST_ARMED], $sformatf(
          "corners: STATUS 0x%0h after the next frame start, armed and not fired expected", status
          ));
      env.ch_read(ch, 8'h88, value);
      tb_log::check_eq(value, det_cfg_word(6, 1, 0, 0),
                       "corners: committed DET_CFG after the frame start");
      env.stream(ch, 240);
      env.dig.cfg[ch].pattern   = PAT_TONE;
      env.dig.cfg[ch].amplitude = 20000;
      env.stream(ch, 256);
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);
      tb_log::check_eq(env.sb.track[ch].firings, 2, "corners: model firings");
      expect_counter(ch, C_TRIGGERS, 2, "TRIGGERS after re-arming");
      expect_lossless(ch, "fire");
      env.sb.keep_last = 0;
      env.disable_channel(ch);
    endtask

    // Full-scale square waves through a rectangular window grow in every stage
    task automatic square_growth();
      int ch = 3;
      int sizes  [5] = '{12, 10, 9, 8, 6};
      int periods[5] = '{8, 1024, 2, 16, 64};
      env.sb.keep_last = 1;
      foreach (sizes[k]) begin
        tb_setup s = new(ch);
        int n_points = 1 << sizes[k];
        int last;
        int unsigned start;
        bit grows = 1;
        string shifts = "";
        tb_bytes_t rec;
        s.log2n = sizes[k];
        s.hop = n_points;
        s.raw = 1;
        s.log2p = 3;
        s.table_id = 2;
        s.fs_base = 0;
        s.fs_count = 16;
        s.slot_log2 = clog2(64 + 8 * n_points);
        s.slot_count = 4;
        env.dig.cfg[ch].pattern = PAT_VECTOR;
        env.dig.cfg[ch].vector.delete();
        for (int n = 0; n < periods[k]; n++) begin
          bit [15:0] i_part = n < periods[k] / 2 ? 16'h7FFF : 16'h8000;
          bit [15:0] q_part = (n + periods[k] / 4) % periods[k] < periods[k] / 2 ? 16'h7FFF : 16'h8000;
          env.dig.cfg[ch].vector.push_back({i_part, q_part});
        end
        tb_log::info(
            $sformatf(
            "corners: full-scale square wave of period %0d at N = %0d", periods[k], n_points));
        run_frames(ch, s, 2, 1);

        // Check with the model that every stage after the first grew
        last  = int'(env.sb.track[ch].seq) - 1;
        start = env.sb.track[ch].frame_start[last];
        hth_m_fft_clear();
        for (int n = 0; n < n_points; n++) begin
          bit [31:0] d = env.dig.data[ch][start+n];
          int w = hth_m_window(2, sizes[k], 0, n);
          hth_m_fft_put(n, int'($signed(d[31:16])) * w, int'($signed(d[15:0])) * w);
        end
        hth_m_fft_run(sizes[k]);
        for (int st = 1; st <= hth_m_fft_stages(); st++) begin
          shifts = {shifts, $sformatf(" %0d", hth_m_fft_shift(st))};
          if (st > 1 && hth_m_fft_shift(st) == 0) grows = 0;
        end
        tb_log::check(
            grows, $sformatf(
            "corners: N = %0d square wave does not grow in every stage (shifts%s)", n_points, shifts
            ));
        rec = env.sb.last_record[ch];
        if (rec.size() >= 64)
          tb_log::check_eq($signed({rec[17], rec[16]}), hth_m_fft_bexp(), $sformatf(
                           "corners: N = %0d block exponent", n_points));
        tb_log::info($sformatf(
                     "corners: N = %0d stage shifts%s, E = %0d", n_points, shifts, hth_m_fft_bexp()
                     ));
      end
      env.sb.keep_last = 0;
    endtask

    // Eight 64-point channels at HOP 16 at the rate of the whole engine budget
    task automatic eight_at_budget();
      localparam int FRAMES = 60;
      localparam int HOP = 16;
      int period;
      real rate;
      real budget;
      tb_setup s[8];
      int unsigned total_want = 0;
      int unsigned waited = 0;

      // Two engines carry one 64-point frame every 104 / 2 cycles, eight channels share them
      period = 8 * budget_cost(6) / (2 * HOP);
      rate   = 8.0 * 80.0 / real'(period);
      budget = 2.0 * real'(HOP) * 80.0 / real'(budget_cost(6));
      tb_log::info(
          $sformatf(
          "corners: eight channels at N = 64, HOP 16, a sample every %0d cycles each", period));
      for (int ch = 0; ch < 8; ch++) begin
        s[ch] = new(ch);
        s[ch].log2n = 6;
        s[ch].hop = HOP;
        s[ch].table_id = ch % 4;
        s[ch].log2p = 3 + ch % 4;
        s[ch].detector = ch % 3;
        s[ch].trace_mode = ch % 5;
        s[ch].avg_shift = s[ch].trace_mode == 2 ? 1 : (s[ch].trace_mode == 1 ? 2 : 0);
        s[ch].fs_base = 4 * ch;
        s[ch].fs_count = 4;
        s[ch].tr_base = 1024 * ch;
        s[ch].tr_size = 64;
        s[ch].slot_log2 = 8;
        s[ch].slot_count = 32;
        env.configure(ch, s[ch]);
        env.dig.cfg[ch].period = period;
        env.dig.cfg[ch].gap_pct = 0;
        env.dig.cfg[ch].pattern = ch % 2 ? PAT_TONE : PAT_RANDOM;
        env.dig.cfg[ch].amplitude = 4000 + 3000 * ch;
        env.dig.cfg[ch].tone_milli = 23 + 57 * ch;
        env.dig.cfg[ch].stamp_mode = TS_GLOBAL;
      end
      for (int ch = 0; ch < 8; ch++) env.dig.start(ch, 64 + (FRAMES - 1) * HOP);
      for (int ch = 0; ch < 8; ch++) env.dig.wait_quiet(ch);
      for (int ch = 0; ch < 8; ch++) begin
        env.sb.track[ch].advance();
        total_want += env.sb.track[ch].records_expected;
      end
      forever begin
        int unsigned got = 0;
        for (int ch = 0; ch < 8; ch++) got += env.sb.published[ch];
        if (got >= total_want || waited > 200000) break;
        env.wait_cycles(500);
        waited += 500;
      end
      for (int ch = 0; ch < 8; ch++) begin
        expect_lossless(ch, "budget");
        expect_counter(ch, C_FRAMES, FRAMES, "FRAMES at the budget rate");
        expect_counter(ch, C_SAMPLE_DROPS, 0, "SAMPLE_DROPS at the budget rate");
      end
      tb_log::result("corners_rate_64pt_hop16", $sformatf("%.2f", rate), "MS/s", $sformatf(
                     "<= %.2f, two engines at %0d cycles a frame", budget, budget_cost(6)));
      for (int ch = 0; ch < 8; ch++) env.disable_channel(ch);
    endtask
  endclass

  // Isolation: a full ring and a commit every frame beside three steady channels
  class test_isolation extends tb_corner_base;
    bit b_running;
    int unsigned b_frames;

    function new(tb_env env);
      super.new(env, "isolation");
      tb_log::watchdog = 600_000;
    endfunction

    // Channel B: stream one frame, then commit the other size
    task automatic commit_every_frame(int ch);
      int log2n = 9;
      b_frames = 0;
      while (b_running) begin
        int next = log2n == 9 ? 8 : 9;
        env.stream(ch, 1 << log2n);
        b_frames++;
        env.commit_running(ch, '{C_FFT_CFG, C_HOP, C_DET_CFG},
                           '{
                               fft_cfg_word(next, 0, 1, 0),
                               32'(1 << next),
                               det_cfg_word(next - 2, next % 3, next % 2, 2)
                           });
        log2n = next;
      end
    endtask

    task automatic body();
      localparam int RUN_CYCLES = 90000;
      localparam int FRAME_PERIOD = 2048;
      int a = 0;
      int b = 1;
      int steady[3] = '{2, 3, 4};
      int log2n[5] = '{12, 9, 10, 8, 6};
      int hops[5] = '{2048, 512, 512, 256, 64};
      int periods[5] = '{6, 4, 4, 8, 32};
      int tables[5] = '{0, 1, 1, 3, 3};
      int bases[5] = '{0, 0, 0, 8, 0};
      int log2p[5] = '{8, 7, 7, 6, 4};
      int granules[5] = '{16, 4, 4, 2, 1};
      int slots[5] = '{10, 10, 10, 8, 7};
      int counts[5] = '{2, 16, 16, 16, 16};
      int limit = 2 * FRAME_PERIOD + 4000;
      int fs = 0;
      tb_setup s[5];
      longint unsigned latency_max[8];
      int unsigned measured[8];
      longint unsigned worst = 0;
      int unsigned dropped = 0;
      longint unsigned t0;
      int iteration = 0;
      bit [31:0] value;

      env.load_window(0, 0, 12, 1);
      env.load_window(1, 0, 10, 2);
      env.load_window(3, 0, 6, 1);
      env.load_window(3, 8, 8, 3);
      for (int ch = 0; ch < 5; ch++) begin
        s[ch] = new(ch);
        s[ch].log2n = log2n[ch];
        s[ch].hop = hops[ch];
        s[ch].table_id = tables[ch];
        s[ch].win_base = bases[ch];
        s[ch].log2p = log2p[ch];
        s[ch].detector = ch % 3;
        s[ch].trace_mode = ch == 2 ? 3 : (ch == 4 ? 4 : 0);
        s[ch].fs_base = fs;
        s[ch].fs_count = granules[ch];
        fs += granules[ch];
        s[ch].tr_base = 1024 * ch;
        s[ch].tr_size = 512;
        s[ch].slot_log2 = slots[ch];
        s[ch].slot_count = counts[ch];
        env.configure(ch, s[ch]);
        env.dig.cfg[ch].period = periods[ch];
        env.dig.cfg[ch].pattern = ch % 2 ? PAT_TONE : PAT_RANDOM;
        env.dig.cfg[ch].tone_milli = 31 + 73 * ch;
        env.dig.cfg[ch].amplitude = 9000 + 4000 * ch;
        tb_log::info(
            $sformatf(
            "isolation: ch%0d %s, a sample every %0d cycles", ch, s[ch].describe(), periods[ch]));
        latency_max[ch] = 0;
        measured[ch] = 0;
      end
      env.sb.auto_poll = 0;
      env.sb.active[a] = 0;
      tb_log::info(
          "isolation: ch0 ring never consumed, ch1 commits every frame, ch2 to ch4 steady");
      env.dig.start(a);
      foreach (steady[i]) env.dig.start(steady[i]);
      b_running = 1;
      fork
        commit_every_frame(b);
      join_none

      // Poll PROD_IDX of the steady channels often, so each record is timed when it appears
      t0 = env.dig.cycle;
      forever begin
        bit stopping = env.dig.cycle - t0 >= RUN_CYCLES;
        bit pending = 0;
        if (stopping && b_running) begin
          b_running = 0;
          foreach (steady[i]) env.dig.stop(steady[i]);
          env.dig.stop(a);
          foreach (steady[i]) env.dig.wait_quiet(steady[i]);
          while (env.dig.on[b] || env.dig.busy(b)) env.wait_cycles(1);
          foreach (steady[i]) env.sb.track[steady[i]].advance();
          tb_log::info(
              $sformatf(
              "isolation: streams stopped at cycle %0d, ch1 ran %0d frames", env.dig.cycle, b_frames
              ));
        end
        foreach (steady[i]) env.sb.check_ring(steady[i]);
        iteration++;
        if (iteration % 8 == 0) env.sb.check_ring(b);
        if (stopping && !b_running) begin
          foreach (steady[i])
          if (env.sb.published[steady[i]] < env.sb.track[steady[i]].records_expected) pending = 1;
          if (!pending || env.dig.cycle - t0 > RUN_CYCLES + 60000) break;
        end
      end
      for (int ch = 1; ch < 5; ch++) env.sb.check_ring(ch);
      env.sb.track[b].advance();
      env.wait_records(b, env.sb.track[b].records_expected);

      // Steady channels: no loss, exact records, latency within the target
      foreach (steady[i]) begin
        int ch = steady[i];
        foreach (env.sb.seen_at[ch][seq]) begin
          longint unsigned last = env.sb.track[ch].base + seq * s[ch].hop + (1 << s[ch].log2n) - 1;
          if (last < env.dig.taken_at[ch].size() && env.sb.seen_at[ch][seq] > env.dig.taken_at[ch][last]) begin
            longint unsigned latency = env.sb.seen_at[ch][seq] - env.dig.taken_at[ch][last];
            if (latency > latency_max[ch]) latency_max[ch] = latency;
            measured[ch]++;
          end else begin
            tb_log::error($sformatf(
                          "isolation: ch%0d record %0d seen before its last sample", ch, seq));
          end
        end
        expect_lossless(ch, "isolation");
        dropped += env.sb.unpublished(ch);
        tb_log::check(measured[ch] == env.sb.matched[ch], $sformatf(
                      "isolation: ch%0d latency measured on %0d of %0d records",
                      ch,
                      measured[ch],
                      env.sb.matched[ch]
                      ));
        tb_log::info($sformatf(
                     "isolation: ch%0d frame-to-record latency at most %0d cycles over %0d records",
                     ch,
                     latency_max[ch],
                     measured[ch]
                     ));
        if (latency_max[ch] > worst) worst = latency_max[ch];
      end
      tb_log::check(worst < limit, $sformatf(
                    "isolation: latency %0d cycles, target under %0d", worst, limit));
      tb_log::check(dropped == 0, $sformatf(
                    "isolation: %0d frames of the steady channels lost", dropped));

      // The disturbing channels
      tb_log::check_eq(env.sb.mismatched[b], 0,
                       "isolation: ch1 records that differ from the model");
      tb_log::check_eq(env.sb.track[b].commits_applied, b_frames, "isolation: ch1 commits taken");
      env.read_counter(b, C_FRAME_DROPS, value);
      tb_log::info($sformatf(
                   "isolation: ch1 %0d records matched, FRAME_DROPS %0d", env.sb.matched[b], value
                   ));
      env.ch_read(a, C_PROD_IDX, value);
      tb_log::check_eq(value, s[a].slot_count - 1, "isolation: ch0 PROD_IDX of its full ring");
      env.read_counter(a, C_RECORD_DROPS, value);
      tb_log::check(value > 0, "isolation: ch0 dropped no record, so its ring was never full");
      tb_log::info($sformatf("isolation: ch0 RECORD_DROPS %0d", value));
      tb_log::result("isolation_latency_max", $sformatf("%0d", worst), "cycles", $sformatf(
                     "< %0d", limit));
      tb_log::result("isolation_dropped_frames", $sformatf("%0d", dropped), "frames", "0");
      env.sb.auto_poll = 1;
      for (int ch = 1; ch < 5; ch++) env.disable_channel(ch);
      env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
      hth_m_disable(a);
      hth_m_drained(a);
    endtask
  endclass

  // Samples dropped on a full partition, frames dropped on a full ready queue
  class test_drops extends tb_corner_base;
    longint prev_seq;
    longint unsigned prev_start;
    int unsigned gaps;
    int unsigned restarts;
    int unsigned survivors;

    function new(tb_env env);
      super.new(env, "drops");
      tb_log::watchdog = 800_000;
    endfunction

    // Check each record's place in the grid and its bytes against the model
    task automatic check_records(int ch, tb_setup s);
      bit [31:0] addrs[$];
      int n_points = 1 << s.log2n;
      take_records(ch, addrs);
      foreach (addrs[i]) begin
        bit [31:0] addr = addrs[i];
        longint seq = longint'(field(addr, 4, 4));
        longint unsigned start = field(addr, 8, 8);
        bit [15:0] flags = 16'(field(addr, 18, 2));
        bit restart;
        string what = $sformatf("ch%0d seq %0d", ch, seq);
        if (start + n_points > env.dig.data[ch].size() || start < env.sb.track[ch].base) begin
          tb_log::error($sformatf("%s: time stamp %0d names no frame of the stream", what, start));
          continue;
        end
        if (seq <= prev_seq) begin
          tb_log::error($sformatf("%s: after sequence %0d", what, prev_seq));
          continue;
        end
        if (prev_seq < 0) begin
          tb_log::check(seq == 0 && start == env.sb.track[ch].base, $sformatf(
                        "%s: first record starts at sample %0d, expected sequence 0 at %0d",
                        what,
                        start - env.sb.track[ch].base,
                        0
                        ));
          restart = 0;
        end else begin
          restart = start != prev_start + longint'(seq - prev_seq) * s.hop;
        end

        // A restarted grid begins after a dropped sample that no surviving frame holds
        if (restart) begin
          restarts++;
          tb_log::check(start > prev_start + n_points, $sformatf(
                        "%s: grid restarts at sample %0d inside the previous frame at %0d",
                        what,
                        start - env.sb.track[ch].base,
                        prev_start - env.sb.track[ch].base
                        ));
          tb_log::info($sformatf(
                       "drops: %s restarts the grid at sample %0d after %0d lost frames",
                       what,
                       start - env.sb.track[ch].base,
                       seq - prev_seq - 1
                       ));
        end
        tb_log::check(flags[0] == restart, $sformatf(
                      "%s: discontinuity flag %0d, frame %s the grid",
                      what,
                      flags[0],
                      restart ? "restarts" : "continues"
                      ));
        gaps += int'(seq - prev_seq - 1);
        for (int n = 0; n < n_points; n++)
        hth_m_frame_sample(ch, n, int'(env.dig.data[ch][start+n]));
        void'(hth_m_frame_run(ch, int'(seq), longint'(start), int'(restart)));
        void'(compare_model(ch, addr, 16'h0, what));
        survivors++;
        prev_seq   = seq;
        prev_start = start;
      end
      release_records(ch, addrs);
    endtask

    function void start_count();
      prev_seq = -1;
      prev_start = 0;
      gaps = 0;
      restarts = 0;
      survivors = 0;
    endfunction

    // Compare the drop counters with the sequence gaps of the records
    task automatic check_counts(int ch, tb_setup s, string what, bit expect_sample_drops);
      bit [31:0] sample_drops, frame_drops, frames, records, record_drops;
      longint unsigned stream_end = env.dig.data[ch].size();
      int unsigned trailing = 0;

      // Complete frames on the last grid after the last record were lost too
      if (stream_end >= prev_start + (1 << s.log2n))
        trailing = int'((stream_end - prev_start - (1 << s.log2n)) / s.hop);
      env.read_counter(ch, C_SAMPLE_DROPS, sample_drops);
      env.read_counter(ch, C_FRAME_DROPS, frame_drops);
      env.read_counter(ch, C_FRAMES, frames);
      env.read_counter(ch, C_RECORDS, records);
      env.read_counter(ch, C_RECORD_DROPS, record_drops);
      tb_log::info($sformatf(
                   "drops: %s: %0d records, %0d lost by sequence, %0d restarts, SAMPLE_DROPS %0d FRAME_DROPS %0d FRAMES %0d",
                   what,
                   survivors,
                   gaps,
                   restarts,
                   sample_drops,
                   frame_drops,
                   frames
                   ));
      tb_log::check_eq(
          frame_drops, gaps + trailing, $sformatf(
          "%s: FRAME_DROPS against the sequence gaps and %0d lost at the end", what, trailing));
      tb_log::check_eq(frames, survivors, $sformatf("%s: FRAMES against the records", what));
      tb_log::check_eq(records, survivors, $sformatf("%s: RECORDS", what));
      tb_log::check_eq(record_drops, 0, $sformatf("%s: RECORD_DROPS", what));
      tb_log::check(restarts <= sample_drops, $sformatf(
                    "%s: %0d grid restarts but SAMPLE_DROPS %0d", what, restarts, sample_drops));
      tb_log::check(frame_drops > 0, $sformatf("%s: no frame dropped", what));
      if (expect_sample_drops) begin
        tb_log::check(sample_drops > 0 && restarts > 0, $sformatf(
                      "%s: SAMPLE_DROPS %0d and %0d restarts, both expected above 0",
                      what,
                      sample_drops,
                      restarts
                      ));
        expect_event(ch, EV_SAMPLE_DROP, 1, "SAMPLE_DROP");
      end else begin
        tb_log::check_eq(sample_drops, 0, $sformatf("%s: SAMPLE_DROPS", what));
        tb_log::check_eq(restarts, 0, $sformatf("%s: grid restarts", what));
      end
      expect_event(ch, EV_FRAME_DROP, 1, "FRAME_DROP");
    endtask

    task automatic body();
      partition_full();
      queue_full();
    endtask

    // A full-rate channel with room for N + 512 samples while two 4096-point channels fill the engines
    task automatic partition_full();
      int a = 0;
      tb_setup s = new(a);
      tb_setup big[2];
      env.load_window(0, 0, 12, 1);
      env.load_window(1, 0, 10, 2);
      s.log2n = 10;
      s.hop = 512;
      s.table_id = 1;
      s.log2p = 7;
      s.detector = 0;
      s.fs_base = 0;
      s.fs_count = 3;
      s.slot_log2 = 9;
      s.slot_count = 64;
      env.configure(a, s);
      own_ring(a, s);
      env.dig.cfg[a].period = 1;
      env.dig.cfg[a].pattern = PAT_TONE;
      env.dig.cfg[a].amplitude = 12000;
      env.dig.cfg[a].noise = 40;
      env.dig.cfg[a].stamp_mode = TS_CHANNEL;
      env.dig.cfg[a].stamp_base = 0;
      env.dig.cfg[a].stamp_step = 1;
      for (int i = 0; i < 2; i++) begin
        big[i] = new(1 + i);
        big[i].log2n = 12;
        big[i].hop = 4096;
        big[i].raw = 1;
        big[i].log2p = 8;
        big[i].fs_base = 3 + 16 * i;
        big[i].fs_count = 16;
        big[i].slot_log2 = 16;
        big[i].slot_count = 4;
        env.configure(1 + i, big[i]);
        env.dig.cfg[1+i].period  = 2;
        env.dig.cfg[1+i].pattern = PAT_RANDOM;
      end
      start_count();

      // Two frames with idle engines, then rounds with both engines on 4096 points
      tb_log::info("drops: ch0 N = 1024 at a sample a cycle in 1536 samples of frame store");
      env.stream(a, 2048);
      for (int round = 0; round < 3; round++) begin
        env.dig.start(1, 4096);
        env.dig.start(2, 4096);
        env.dig.wait_quiet(1);
        env.dig.wait_quiet(2);
        env.wait_cycles(200);
        tb_log::info($sformatf(
                     "drops: round %0d, ch0 streams 3072 samples while both engines are busy", round
                     ));
        env.stream(a, 3072);
        check_records(a, s);
      end
      env.wait_cycles(12000);
      env.stream(a, 2048);
      wait_settled(a);
      check_records(a, s);
      check_counts(a, s, "full partition", 1);
      for (int ch = 1; ch < 3; ch++) begin
        env.sb.track[ch].advance();
        env.wait_records(ch, env.sb.track[ch].records_expected, 100000);
        tb_log::check_eq(env.sb.mismatched[ch], 0, $sformatf(
                         "drops: ch%0d records that differ from the model", ch));
        env.disable_channel(ch);
      end
      env.apb.wr(ch_addr(a, C_CTRL), 32'h0);
      hth_m_disable(a);
      hth_m_drained(a);
    endtask

    // A 64-point channel at HOP 16 and a sample a cycle fills its 64-entry ready queue
    task automatic queue_full();
      int ch = 5;
      tb_setup s = new(ch);
      s.log2n = 6;
      s.hop = 16;
      s.log2p = 3;
      s.detector = 2;
      s.fs_base = 40;
      s.fs_count = 8;
      s.slot_log2 = 7;
      s.slot_count = 512;
      env.configure(ch, s);
      own_ring(ch, s);
      env.dig.cfg[ch].period = 1;
      env.dig.cfg[ch].pattern = PAT_RANDOM;
      env.dig.cfg[ch].amplitude = 20000;
      env.dig.cfg[ch].stamp_mode = TS_CHANNEL;
      env.dig.cfg[ch].stamp_base = 0;
      env.dig.cfg[ch].stamp_step = 1;
      start_count();
      tb_log::info(
          "drops: ch5 N = 64, HOP 16, 4000 samples at a sample a cycle into 4096 samples of frame store");
      env.stream(ch, 4000);
      wait_settled(ch);
      check_records(ch, s);
      check_counts(ch, s, "full ready queue", 0);
      env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
      hth_m_disable(ch);
      hth_m_drained(ch);
    endtask
  endclass

  // A running commit whose record no longer fits, and mask writes during comparison
  class test_commit_refused extends tb_corner_base;
    bit writer_on;
    int unsigned mask_writes;

    function new(tb_env env);
      super.new(env, "commit_refused");
      tb_log::watchdog = 600_000;
    endfunction

    task automatic body();
      env.load_window(3, 8, 8, 1);
      record_too_large();
      mask_during_compare();
    endtask

    task automatic expect_refused(int ch, bit [7:0] offsets[$], bit [31:0] values[$],
                                  bit [31:0] committed_det, string what);
      bit [31:0] status;
      bit [31:0] value;
      tb_log::info($sformatf("commit_refused: %s", what));
      env.apb.wr(ch_addr(ch, C_EVENTS), 32'h7FF);
      env.commit_running(ch, offsets, values, 1);
      env.ch_status(ch, status);
      tb_log::check(!status[ST_COMMIT_PENDING], $sformatf(
                    "commit_refused: %s: STATUS 0x%0h shows a pending commit", what, status));
      expect_event(ch, EV_CFG_ERR, 1, $sformatf("CFG_ERR after %s", what));
      env.ch_read(ch, 8'h88, value);
      tb_log::check_eq(value, committed_det, $sformatf("commit_refused: %s: committed DET_CFG", what
                       ));
      env.ch_read(ch, 8'h80, value);
      tb_log::check_eq(value, fft_cfg_word(8, 0, 3, 8), $sformatf(
                       "commit_refused: %s: committed FFT_CFG", what));
    endtask

    // Record of 64 + 2P bytes in a slot of 256 bytes
    task automatic record_too_large();
      int ch = 2;
      tb_setup s = new(ch);
      s.log2n = 8;
      s.hop = 256;
      s.table_id = 3;
      s.win_base = 8;
      s.log2p = 5;
      s.detector = 1;
      s.tr_size = 512;
      s.slot_log2 = 8;
      s.slot_count = 8;
      env.configure(ch, s);
      env.dig.cfg[ch].period  = 3;
      env.dig.cfg[ch].pattern = PAT_TONE;
      env.dig.cfg[ch].noise   = 10;
      env.stream(ch, 2 * 256 + 100);
      expect_refused(ch, '{C_DET_CFG}, '{det_cfg_word(8, 1, 0, 0)}, s.det_cfg(),
                     "P = 256 gives a record of 576 bytes for a 256-byte slot");
      env.stream(ch, 256);
      expect_refused(ch, '{C_DET_CFG, C_FFT_CFG}, '{s.det_cfg(), fft_cfg_word(8, 1, 3, 8)},
                     s.det_cfg(), "raw bins give a record of 2112 bytes for a 256-byte slot");
      env.stream(ch, 256);
      tb_log::info("commit_refused: P = 64 gives 192 bytes and is taken");
      env.commit_running(ch, '{C_FFT_CFG, C_DET_CFG}, '{s.fft_cfg(), det_cfg_word(6, 2, 0, 0)});
      env.stream(ch, 3 * 256);
      env.sb.track[ch].advance();
      env.wait_records(ch, env.sb.track[ch].records_expected);
      env.apb.read_check(ch_addr(ch, 8'h88), det_cfg_word(6, 2, 0, 0), '1, "committed DET_CFG");
      tb_log::check_eq(env.sb.track[ch].commits_applied, 1, "commit_refused: commits taken");
      expect_lossless(ch, "commit_refused");
      env.disable_channel(ch);
    endtask

    task automatic mask_writer(int tr_base, int points, int level_a, int level_b);
      bit phase = 1;
      while (writer_on) begin
        int level = phase ? level_b : level_a;
        for (int j = 0; j < points && writer_on; j += 2) begin
          env.apb.wr(MASK_BASE + 16'(2 * (tr_base + j)), {16'(level), 16'(level)});
          mask_writes++;
        end
        phase = !phase;
      end
    endtask

    // Stream whole frames of one pattern
    task automatic frames(int ch, tb_pattern_e pattern, int amplitude, int count);
      env.dig.cfg[ch].pattern   = pattern;
      env.dig.cfg[ch].amplitude = amplitude;
      env.stream(ch, count * 256);
    endtask

    // Compare the records with the model; either = 1 allows the mask-hit flag of either mask level
    task automatic check_mask_records(int ch, tb_setup s, int level_a, int level_b, bit either,
                                      ref int unsigned must_hit, ref int unsigned must_miss,
                                      ref longint next_seq);
      bit [31:0] addrs[$];
      take_records(ch, addrs);
      foreach (addrs[i]) begin
        bit [31:0] addr = addrs[i];
        longint seq = longint'(field(addr, 4, 4));
        bit [15:0] flags = 16'(field(addr, 18, 2));
        int unsigned start;
        int top = 0;
        bit must, may;
        string what = $sformatf("ch%0d seq %0d", ch, seq);
        tb_log::check(seq == next_seq, $sformatf("%s: expected sequence %0d", what, next_seq));
        next_seq = seq + 1;
        start = env.sb.track[ch].base + int'(seq) * 256;
        for (int n = 0; n < 256; n++) hth_m_frame_sample(ch, n, int'(env.dig.data[ch][start+n]));
        void'(hth_m_frame_run(ch, int'(seq), longint'(env.dig.stamp[ch][start]), 0));
        for (int j = 0; j < (1 << s.log2p); j++)
        if (hth_m_frame_point(ch, j) > top) top = hth_m_frame_point(ch, j);
        must = top > (level_a > level_b ? level_a : level_b);
        may  = top > (level_a < level_b ? level_a : level_b);
        if (either) begin
          void'(compare_model(ch, addr, 16'h2, what));
          tb_log::check(flags[1] ? may : !must, $sformatf(
                        "%s: mask-hit flag %0d with largest point %0d against mask levels %0d and %0d",
                        what,
                        flags[1],
                        top,
                        level_a,
                        level_b
                        ));
          if (must) must_hit++;
          if (!may) must_miss++;
        end else void'(compare_model(ch, addr, 16'h0, what));
        tb_log::info($sformatf(
                     "commit_refused: %s largest point %0d, hit flag %0d%s",
                     what,
                     top,
                     flags[1],
                     either ? (must == may ? " (decided)" : " (either)") : ""
                     ));
      end
      release_records(ch, addrs);
    endtask

    // Rewrite the masks of an armed channel between two levels while its frames are compared
    task automatic mask_during_compare();
      localparam int LEVEL_A = 6400;
      localparam int LEVEL_B = 7040;
      int ch = 4;
      tb_setup s = new(ch);
      int unsigned must_hit = 0;
      int unsigned must_miss = 0;
      int unsigned dummy_hit = 0;
      int unsigned dummy_miss = 0;
      longint next_seq = 0;
      bit [31:0] status;
      s.log2n = 8;
      s.hop = 256;
      s.table_id = 3;
      s.win_base = 8;
      s.log2p = 5;
      s.detector = 0;
      s.tr_base = 4096;
      s.tr_size = 32;
      s.slot_log2 = 8;
      s.slot_count = 64;
      s.arm = 1;
      s.cap_size = 4096;
      for (int j = 0; j < 32; j += 2) begin
        env.apb.wr(MASK_BASE + 16'(2 * (s.tr_base + j)), {16'(LEVEL_A), 16'(LEVEL_A)});
        hth_m_mask_write(s.tr_base + j, LEVEL_A);
        hth_m_mask_write(s.tr_base + j + 1, LEVEL_A);
      end
      env.configure(ch, s);
      own_ring(ch, s);
      env.dig.cfg[ch].period = 2;
      env.dig.cfg[ch].tone_milli = 203;

      // Fire the trigger with the masks at rest
      tb_log::info("commit_refused: armed ch4, a loud frame fires with the masks at rest");
      frames(ch, PAT_TONE, 20000, 1);
      frames(ch, PAT_RANDOM, 50, 1);
      wait_settled(ch);
      check_mask_records(ch, s, LEVEL_A, LEVEL_A, 0, dummy_hit, dummy_miss, next_seq);

      // Frames compared while every mask point switches between the two levels
      tb_log::info(
          $sformatf(
          "commit_refused: masks rewritten between %0d and %0d during 12 frames", LEVEL_A, LEVEL_B
          ));
      mask_writes = 0;
      writer_on   = 1;
      fork
        mask_writer(s.tr_base, 32, LEVEL_A, LEVEL_B);
      join_none
      for (int k = 0; k < 4; k++) begin
        frames(ch, PAT_RANDOM, 50, 1);
        frames(ch, PAT_TONE, 20000, 1);
        frames(ch, PAT_TONE, 1400 + 300 * k, 1);
      end
      wait_settled(ch);
      writer_on = 0;
      env.wait_cycles(50);
      for (int j = 0; j < 32; j += 2)
        env.apb.wr(MASK_BASE + 16'(2 * (s.tr_base + j)), {16'(LEVEL_A), 16'(LEVEL_A)});
      check_mask_records(ch, s, LEVEL_A, LEVEL_B, 1, must_hit, must_miss, next_seq);
      tb_log::info($sformatf(
                   "commit_refused: %0d mask writes, %0d frames had to hit, %0d had to miss",
                   mask_writes,
                   must_hit,
                   must_miss
                   ));
      tb_log::check(must_hit >= 2 && must_miss >= 2, $sformatf(
                    "commit_refused: stimulus gave %0d decided hits and %0d decided misses, 2 each needed",
                    must_hit,
                    must_miss
                    ));

      // Exact again once the masks are at rest
      frames(ch, PAT_TONE, 20000, 1);
      frames(ch, PAT_RANDOM, 50, 1);
      wait_settled(ch);
      check_mask_records(ch, s, LEVEL_A, LEVEL_A, 0, dummy_hit, dummy_miss, next_seq);
      expect_counter(ch, C_TRIGGERS, 1, "TRIGGERS");
      env.ch_status(ch, status);
      tb_log::check(status[ST_FIRED], $sformatf(
                    "commit_refused: STATUS 0x%0h, FIRED expected", status));
      expect_counter(ch, C_FRAME_DROPS, 0, "FRAME_DROPS");
      expect_counter(ch, C_RECORD_DROPS, 0, "RECORD_DROPS");
      env.apb.wr(ch_addr(ch, C_CTRL), 32'h0);
      hth_m_disable(ch);
      hth_m_drained(ch);
    endtask
  endclass

  `include "dv/tests/top_capture_tests.svh"
  `include "dv/tests/top_resv_tests.svh"
  `include "dv/tests/top_8192_tests.svh"
  `include "dv/tests/top_port_tests.svh"
  `include "dv/tests/top_hist_tests.svh"
  `include "dv/tests/top_zoom_tests.svh"
  `include "dv/tests/top_sys_tests.svh"
  `include "dv/tests/top_restart_tests.svh"

  task automatic run(string name, tb_env env);
    tb_test test;
    case (name)
      "one_channel": begin
        test_one_channel t = new(env);
        test = t;
      end
      "sqnr_4096": begin
        test_sqnr t = new(env);
        test = t;
      end
      "rate_80msps": begin
        test_rate t = new(env);
        test = t;
      end
      "axi_stress": begin
        test_axi t = new(env);
        test = t;
      end
      "ring_full": begin
        test_ring_full t = new(env);
        test = t;
      end
      "reset": begin
        test_reset t = new(env);
        test = t;
      end
      "reset_first": begin
        test_reset_first t = new(env);
        test = t;
      end
      "drain_hist": begin
        test_drain_hist t = new(env);
        test = t;
      end
      "split_queue": begin
        test_split_queue t = new(env);
        test = t;
      end
      "ring_align": begin
        test_ring_align t = new(env);
        test = t;
      end
      "zoom_isolation": begin
        test_zoom_isolation t = new(env);
        test = t;
      end
      "zoom_fire_commit": begin
        test_zoom_fire_commit t = new(env);
        test = t;
      end
      "zoom_hist": begin
        test_zoom_hist t = new(env);
        test = t;
      end
      "zoom_8192": begin
        test_zoom_8192 t = new(env);
        test = t;
      end
      "zoom_adm_limit": begin
        test_zoom_adm_limit t = new(env);
        test = t;
      end
      "registers": begin
        test_regs t = new(env, 0);
        test = t;
      end
      "drain": begin
        test_drain t = new(env);
        test = t;
      end
      "commit": begin
        test_commit t = new(env);
        test = t;
      end
      "tables": begin
        test_tables t = new(env);
        test = t;
      end
      "eight_channels": begin
        test_eight_channels t = new(env);
        test = t;
      end
      "trigger": begin
        test_trigger t = new(env, 0);
        test = t;
      end
      "capture": begin
        test_capture_rate t = new(env);
        test = t;
      end
      "capture_commit": begin
        test_capture_commit t = new(env);
        test = t;
      end
      "capture_two": begin
        test_capture_two t = new(env);
        test = t;
      end
      "capture_disable": begin
        test_capture_disable t = new(env);
        test = t;
      end
      "capture_skip": begin
        test_capture_skip t = new(env);
        test = t;
      end
      "capture_overflow": begin
        test_capture_overflow t = new(env);
        test = t;
      end
      "capture_edges": begin
        test_capture_edges t = new(env);
        test = t;
      end
      "capture_stalls": begin
        test_capture_stalls t = new(env);
        test = t;
      end
      "capture_long": begin
        test_capture_long t = new(env);
        test = t;
      end
      "capture_truncate": begin
        test_capture_truncate t = new(env);
        test = t;
      end
      "capture_many": begin
        test_capture_many t = new(env);
        test = t;
      end
      "capture_rearm": begin
        test_capture_rearm t = new(env);
        test = t;
      end
      "capture_rearm_busy": begin
        test_capture_rearm_busy t = new(env);
        test = t;
      end
      "capture_jobs": begin
        test_capture_jobs t = new(env);
        test = t;
      end
      "capture_reset": begin
        test_capture_reset t = new(env);
        test = t;
      end
      "capture_axi_error": begin
        test_capture_axi_error t = new(env);
        test = t;
      end
      "corners": begin
        test_corners t = new(env);
        test = t;
      end
      "isolation": begin
        test_isolation t = new(env);
        test = t;
      end
      "drops": begin
        test_drops t = new(env);
        test = t;
      end
      "commit_refused": begin
        test_commit_refused t = new(env);
        test = t;
      end
      "resv_mixes": begin
        test_resv_mixes t = new(env);
        test = t;
      end
      "resv_isolation": begin
        test_resv_isolation t = new(env);
        test = t;
      end
      "adm_edges": begin
        test_adm_edges t = new(env);
        test = t;
      end
      "resv_64pt": begin
        test_resv_64pt t = new(env);
        test = t;
      end
      "resv_drr_shares": begin
        test_resv_drr_shares t = new(env);
        test = t;
      end
      "resv_leftover": begin
        test_resv_leftover t = new(env);
        test = t;
      end
      "resv_enable_credit": begin
        test_resv_enable_credit t = new(env);
        test = t;
      end
      "resv_isolation_limit": begin
        test_resv_isolation_limit t = new(env);
        test = t;
      end
      "resv_drr_held": begin
        test_resv_drr_held t = new(env);
        test = t;
      end
      "resv_turns": begin
        test_resv_turns t = new(env);
        test = t;
      end
      "port_chain": begin
        test_port_chain t = new(env);
        test = t;
      end
      "port_hold": begin
        test_port_hold t = new(env);
        test = t;
      end
      "rate_8192_50": begin
        test_rate_8192 t = new(env, 4096);
        test = t;
      end
      "rate_8192_75": begin
        test_rate_8192 t = new(env, 2048);
        test = t;
      end
      "sqnr_8192": begin
        test_sqnr_8192 t = new(env);
        test = t;
      end
      "tables_8192": begin
        test_tables_8192 t = new(env);
        test = t;
      end
      "b2b_8192": begin
        test_b2b_8192 t = new(env);
        test = t;
      end
      "capture_8192": begin
        test_capture_8192 t = new(env);
        test = t;
      end
      "mix_8192": begin
        test_mix_8192 t = new(env);
        test = t;
      end
      "adm_commit_8192": begin
        test_adm_commit_8192 t = new(env);
        test = t;
      end
      "raw_8192": begin
        test_raw_8192 t = new(env);
        test = t;
      end
      "adm_chain_8192": begin
        test_adm_chain_8192 t = new(env);
        test = t;
      end
      "one_channel_8192": begin
        test_one_channel_8192 t = new(env);
        test = t;
      end
      "adm_widths_8192": begin
        test_adm_widths_8192 t = new(env);
        test = t;
      end
      "raw_8192_stalls": begin
        test_raw_8192_stalls t = new(env);
        test = t;
      end
      "capture_rate_8192": begin
        test_capture_rate_8192 t = new(env);
        test = t;
      end
      "square_8192": begin
        test_square_8192 t = new(env);
        test = t;
      end
      "hist_periods": begin
        test_hist_periods t = new(env);
        test = t;
      end
      "hist_rate_1024": begin
        test_hist_rate_1024 t = new(env);
        test = t;
      end
      "hist_eight_64": begin
        test_hist_eight_64 t = new(env);
        test = t;
      end
      "hist_isolation": begin
        test_hist_isolation t = new(env);
        test = t;
      end
      "hist_isolation_share": begin
        test_hist_isolation_share t = new(env);
        test = t;
      end
      "hist_mix_share": begin
        test_hist_mix_share t = new(env);
        test = t;
      end
      "hist_commit_hold": begin
        test_hist_commit_hold t = new(env);
        test = t;
      end
      "hist_mix": begin
        test_hist_mix t = new(env);
        test = t;
      end
      "hist_port_busy": begin
        test_hist_port_busy t = new(env);
        test = t;
      end
      "hist_pages": begin
        test_hist_pages t = new(env);
        test = t;
      end
      "hist_floor_step": begin
        test_hist_floor_step t = new(env);
        test = t;
      end
      "hist_geometry": begin
        test_hist_geometry t = new(env);
        test = t;
      end
      "hist_commit_readout": begin
        test_hist_commit_readout t = new(env);
        test = t;
      end
      "hist_disable_readout": begin
        test_hist_disable_readout t = new(env);
        test = t;
      end
      "hist_ring_full": begin
        test_hist_ring_full t = new(env);
        test = t;
      end
      "hist_axi_error": begin
        test_hist_axi_error t = new(env);
        test = t;
      end
      "hist_reset": begin
        test_hist_reset t = new(env);
        test = t;
      end
      "hist_admission": begin
        test_hist_admission t = new(env);
        test = t;
      end
      "hist_registers": begin
        test_hist_registers t = new(env);
        test = t;
      end
      "zoom_k_sweep_0_2": begin
        test_zoom_k_sweep t = new(env, 0, 2);
        test = t;
      end
      "zoom_k_sweep_3_5": begin
        test_zoom_k_sweep t = new(env, 3, 5);
        test = t;
      end
      "zoom_k_sweep_6_8": begin
        test_zoom_k_sweep t = new(env, 6, 8);
        test = t;
      end
      "zoom_mix": begin
        test_zoom_mix t = new(env);
        test = t;
      end
      "zoom_restart_0_2": begin
        test_zoom_restart t = new(env, 0, 2);
        test = t;
      end
      "zoom_restart_3_5": begin
        test_zoom_restart t = new(env, 3, 5);
        test = t;
      end
      "zoom_restart_6_8": begin
        test_zoom_restart t = new(env, 6, 8);
        test = t;
      end
      "zoom_two_commits": begin
        test_zoom_two_commits t = new(env);
        test = t;
      end
      "zoom_sat": begin
        test_zoom_sat t = new(env);
        test = t;
      end
      "zoom_disable": begin
        test_zoom_disable t = new(env);
        test = t;
      end
      "zoom_ties": begin
        test_zoom_ties t = new(env);
        test = t;
      end
      "zoom_capture": begin
        test_zoom_capture t = new(env);
        test = t;
      end
      "zoom_sqnr": begin
        test_zoom_sqnr t = new(env);
        test = t;
      end
      "zoom_response": begin
        test_zoom_response t = new(env);
        test = t;
      end
      "zoom_spurs": begin
        test_zoom_spurs t = new(env);
        test = t;
      end
      "restart_commit_drops": begin
        test_restart_commit_drops t = new(env);
        test = t;
      end
      "restart_ctrl": begin
        test_restart_ctrl t = new(env, 0);
        test = t;
      end
      "restart_ctrl_drops": begin
        test_restart_ctrl t = new(env, 1);
        test = t;
      end
      "restart_queue_full": begin
        test_restart_queue_full t = new(env);
        test = t;
      end
      "restart_raw": begin
        test_restart_raw t = new(env);
        test = t;
      end
      "restart_avg_lower": begin
        test_restart_avg t = new(env, 0);
        test = t;
      end
      "restart_avg_raise": begin
        test_restart_avg t = new(env, 3);
        test = t;
      end
      default: begin
        tb_log::test_name = name;
        tb_log::error($sformatf("no test named '%s' (+test=NAME)", name));
        tb_log::close(0);
        $finish;
      end
    endcase
    test.run();
  endtask
endpackage
