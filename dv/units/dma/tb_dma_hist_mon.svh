// Histogram monitors of the DMA testbench, included in tb_dma after its main process

  always @(posedge clk) begin
    if (unit_rst_n) begin
      if (hist_first_seen) begin
        int unsigned c;
        hist_rec_t e;
        hist_burst_t bursts[$];
        c = hist_first_ch;
        if (longint'(hist_first_beats) * 16 > (longint'(1) << hist_scfg[c].slot_log2)) begin
          hist_big_model[c]++;
          hist_outcome[c].push_back(1'b0);
        end else if (ring_next(hist_resv_model[c], hist_scfg[c].slot_count) == hist_cons_idx[c])
        begin
          hist_drop_model[c]++;
          hist_outcome[c].push_back(1'b0);
        end else begin
          e.id = hist_first_id;
          e.ch = c;
          e.idx = hist_resv_model[c];
          e.beats = hist_first_beats;
          e.slot = longint'(hist_scfg[c].ring_base) +
              (longint'(hist_resv_model[c]) << hist_scfg[c].slot_log2);
          hist_bursts(e.slot, e.beats, bursts);
          foreach (bursts[i]) begin
            if (bursts[i].addr + 16 * bursts[i].len > HIST_ADDR_TOP) begin
              hist_outside[c]++;
            end
            if (bursts[i].len < 16 && ((bursts[i].addr + 16 * bursts[i].len) % 4096) == 0 &&
                i < bursts.size() - 1)
              hist_page_cuts++;
          end
          for (int b = 0; b < int'(e.beats); b++) begin
            longint unsigned a;
            a = hist_beat_addr(e.slot, e.beats, b);
            if (a < HIST_ADDR_TOP) begin
              if (exp_mem.exists(32'(a))) fail($sformatf("hist slot %h reused before publication", a));
              exp_mem[32'(a)] = hist_beat_data(e.id, c, b);
              exp_written[32'(a)] = 1'b0;
              exp_acked[32'(a)] = 1'b0;
            end
          end
          if (e.beats == HDR_BEATS) hist_n_empty++;
          hist_pending[c].push_back(e);
          hist_outcome[c].push_back(1'b1);
          hist_resv_model[c] = ring_next(hist_resv_model[c], hist_scfg[c].slot_count);
          hist_accepted++;
        end
      end
      hist_first_seen <= hist_valid && hist_ready && hist.first;
      hist_first_ch <= hist.ch;
      hist_first_beats <= hist.beats;
      hist_first_id <= hist.data[95:64];
    end else begin
      hist_first_seen <= 1'b0;
    end
  end

  // Publication, done pulses and events
  always @(posedge clk) begin
    if (unit_rst_n && ch_reset_seen == '0) begin
      for (int c = 0; c < NUM_CH; c++) begin
        bit published;
        published = (hist_prod_idx[c] != hist_prod_seen[c]);
        if (hist_evt[c].record_drop) hist_drop_evt[c]++;
        if (hist_evt[c].record_done) hist_done_evt[c]++;
        if (hist_evt[c].frame_skip || hist_evt[c].freed)
          fail($sformatf("ch %0d histogram event of the histogram unit from the DMA", c));
        if (hist_evt[c].record_done != published)
          fail($sformatf("ch %0d histogram record_done %0d with producer index %0d -> %0d", c,
                         hist_evt[c].record_done, hist_prod_seen[c], hist_prod_idx[c]));
        if (published && !hist_done[c])
          fail($sformatf("ch %0d histogram record published without a done pulse", c));
        if (hist_done[c]) begin
          bit kept;
          hist_done_pulses++;
          if (hist_outcome[c].size() == 0) begin
            fail($sformatf("ch %0d histogram done pulse without a record", c));
          end else begin
            kept = hist_outcome[c].pop_front();
            if (kept != published)
              fail($sformatf("ch %0d histogram done pulse for a %s record %s publication", c,
                             kept ? "kept" : "dropped", published ? "with" : "without"));
          end
        end
        if (published) begin
          hist_rec_t e;
          if (hist_prod_idx[c] != ring_next(hist_prod_seen[c], hist_scfg[c].slot_count))
            fail($sformatf("ch %0d histogram producer index jumped %0d -> %0d", c,
                           hist_prod_seen[c], hist_prod_idx[c]));
          if (hist_pending[c].size() == 0) begin
            fail($sformatf("ch %0d published a histogram record that was not accepted", c));
          end else begin
            e = hist_pending[c].pop_front();
            if (e.idx != hist_prod_seen[c])
              fail($sformatf("ch %0d published histogram slot %0d, expected %0d", c,
                             hist_prod_seen[c], e.idx));
            for (int b = 0; b < int'(e.beats); b++) begin
              longint unsigned a;
              a = hist_beat_addr(e.slot, e.beats, b);
              if (a < HIST_ADDR_TOP) begin
                if (!exp_written[32'(a)] || !exp_acked[32'(a)])
                  fail($sformatf("ch %0d histogram record %0d published with beat %0d at %h %s",
                                 c, e.id, b, a, exp_written[32'(a)] ? "unacknowledged" :
                                 "unwritten"));
                exp_mem.delete(32'(a));
                exp_written.delete(32'(a));
                exp_acked.delete(32'(a));
              end
            end
            hist_published++;
          end
        end
      end
    end
    hist_prod_seen <= hist_prod_idx;
  end

  // Histogram consumer at its own pace
  always @(posedge clk) begin
    if (!unit_rst_n) begin
      hist_cons_idx <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ch_reset[c]) hist_cons_idx[c] <= '0;
        else if (hist_cons_idx[c] != hist_prod_idx[c] && !(hist_stall_low && c < NUM_CH / 2) &&
                 ($urandom % 1000) < hist_cons_pml)
          hist_cons_idx[c] <= RING_IDX_W'(ring_next(hist_cons_idx[c], hist_scfg[c].slot_count));
      end
    end
  end

  // Never take a histogram beat while a histogram burst waits for its grant
  always @(posedge clk) begin
    if (unit_rst_n && hist_valid && hist_ready && dut.cand_valid[3] && !dut.grant[3]) begin
      hist_held_takes++;
      fail("histogram beat taken while a histogram burst waits");
    end
  end

  // Share: count the grants of the other sources while a histogram burst is ready
  always @(posedge clk) begin
    if (unit_rst_n && share_count && dut.issue) begin
      if (dut.grant[3]) begin
        share_hist_grants++;
        if (share_run > share_run_max) share_run_max = share_run;
        share_closed += share_run;
        share_run = 0;
      end else begin
        share_other_grants++;
        if (dut.cand_valid[3]) begin
          share_run++;
          share_contended++;
        end
      end
    end
  end

  // Count records published from the reorder window
  always @(posedge clk) begin
    if (unit_rst_n) n_flagged_pubs += $countones(dut.pub_flagged);
  end

  // Busy must not see histogram records
  always @(posedge clk) begin
    if (unit_rst_n && hist_busy_check && busy != '0)
      fail($sformatf("busy %b with only histogram records in the DMA", busy));
  end
