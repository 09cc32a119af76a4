// Raw unload tables against the queue model

module tb_unload_tables;
  import hth_pkg::*;

  localparam longint QUEUE_BEATS = 2048;
  localparam longint TRACE_BEATS_MAX = 516;
  localparam longint PAGE_BYTES = 4096;
  localparam longint BEAT_BYTES = 16;
  localparam longint BURST_BEATS = 16;
  localparam longint HDR_BEATS = 4;
  // Raw bins and traces of every P of every N, 67 kinds at N_min = 64
  localparam int unsigned KINDS_MAX = 72;
  // Cycles of the other sources per grant of a queue and the allowance for the place in the
  // port's turn, histogram share off and on
  localparam longint PER_GRANT[2] = '{32, 35};
  localparam longint PHASE[2] = '{64, 86};
  localparam string MODEL_RUNS[2] = '{
      "python3 dv/units/dma/raw_unload.py --check",
      "python3 dv/units/regs/unload_model.py"
  };

  typedef struct {
    longint beats;
    longint cost;
    longint growth;
  } kind_t;

  int errors = 0;
  int checked = 0;

  function automatic longint stages(int log2n);
    return (log2n + 1) / 2;
  endfunction

  function automatic longint later_stages(int log2n);
    return (stages(log2n) - 1) * ((64'd1 << log2n) / 8 + 8);
  endfunction

  function automatic longint raw_beats(longint n);
    return n / 2 + HDR_BEATS;
  endfunction

  // Grants of a raw record as the specification counts them, one more at each 4 KB boundary
  function automatic longint raw_grants(longint n);
    return n / 32 + (n + 511) / 512 + 1;
  endfunction

  // Grants of a record from offset 64 of its slot; the ring base rule keeps a slot of up to 4 KB
  // inside one page and lets a larger slot meet a page only at multiples of 4 KB from its start
  function automatic longint record_grants(longint payload);
    longint addr, count, room, take, slot;
    bit paged;
    slot = 64;
    while (slot < 64 + BEAT_BYTES * payload) slot = slot * 2;
    paged = slot > PAGE_BYTES;
    addr  = 64;
    count = 0;
    while (payload > 0) begin
      room = paged ? (PAGE_BYTES - addr % PAGE_BYTES) / BEAT_BYTES : payload;
      take = payload;
      if (take > BURST_BEATS) take = BURST_BEATS;
      if (take > room) take = room;
      addr += BEAT_BYTES * take;
      payload -= take;
      count++;
    end
    return count + 1;
  endfunction

  // Shortest spacing of a pipeline's frames in an admitted mix (Histogram throughput)
  function automatic longint frame_spacing(int log2n);
    return stages(log2n) * ((64'd1 << log2n) / 8 + 16) + 32;
  endfunction

  // Port cycles per beat of the costliest content that a full queue can keep, as num / den
  function automatic void queue_cost(input int log2m, input int share, output longint num,
                                     output longint den);
    kind_t kinds [KINDS_MAX];
    int    count;
    longint n, p, spacing, mix_num, mix_den;
    count = 0;

    // List the records of every N from the smallest up
    for (int log2n = log2m; log2n <= LOG2N_MAX; log2n++) begin
      if (count + 11 > KINDS_MAX)
        $fatal(1, "no room for the record kinds of %0d points", 1 << log2n);
      n = 64'd1 << log2n;
      spacing = frame_spacing(log2n);
      kinds[count].beats = raw_beats(n);
      kinds[count].cost = raw_beats(n) + PER_GRANT[share] * record_grants(n / 2);
      kinds[count].growth = kinds[count].cost - ((raw_beats(n) + later_stages(log2n) > spacing) ?
                                                 raw_beats(n) + later_stages(log2n) : spacing);
      count++;
      for (int log2p = 3; log2p <= log2n && log2p <= 12; log2p++) begin
        p = 64'd1 << log2p;
        kinds[count].beats = p / 8 + HDR_BEATS;
        kinds[count].cost = kinds[count].beats + PER_GRANT[share] * record_grants(p / 8);
        kinds[count].growth = kinds[count].cost - spacing;
        count++;
      end
    end

    // Start from the raw record of the smallest N alone, as the first tables did
    n   = 64'd1 << log2m;
    num = raw_beats(n) + PER_GRANT[share] * raw_grants(n);
    den = raw_beats(n);

    // Take every kind that fills on its own, and every pair that balances
    for (int i = 0; i < count; i++) begin
      if (kinds[i].growth >= 0 && kinds[i].cost * den > num * kinds[i].beats) begin
        num = kinds[i].cost;
        den = kinds[i].beats;
      end
      if (kinds[i].growth <= 0) continue;
      for (int j = 0; j < count; j++) begin
        if (kinds[j].growth >= 0) continue;
        mix_num = -kinds[j].growth * kinds[i].cost + kinds[i].growth * kinds[j].cost;
        mix_den = -kinds[j].growth * kinds[i].beats + kinds[i].growth * kinds[j].beats;
        if (mix_num * den > num * mix_den) begin
          num = mix_num;
          den = mix_den;
        end
      end
    end
  endfunction

  // Unload U of a raw frame behind a queue left full, with a following trace frame's wait
  function automatic longint model_unload(int log2n, int log2m, int share);
    longint n, half, first, rest, num, den, b_n, per_n, own, worst, record, room_wait;
    queue_cost(log2m, share, num, den);
    n = 64'd1 << log2n;
    half = n / 2;
    first = (half < QUEUE_BEATS) ? half : QUEUE_BEATS;
    rest = (half > QUEUE_BEATS) ? half - QUEUE_BEATS : 0;
    b_n = raw_beats(n);
    per_n = b_n + PER_GRANT[share] * raw_grants(n);

    // Round the sum of the two parts up once
    own = (num * first * b_n + per_n * rest * den + den * b_n - 1) / (den * b_n) + PHASE[share] -
        later_stages(log2n);
    if (own < half) own = half;

    // Add the longest wait for room of a trace frame after it
    worst = 0;
    for (int log2t = log2m; log2t <= LOG2N_MAX; log2t++) begin
      record = (64'd1 << log2t) / 8 + HDR_BEATS;
      if (record > TRACE_BEATS_MAX) record = TRACE_BEATS_MAX;
      room_wait = (record * num + den - 1) / den + PHASE[share] - later_stages(log2t);
      if (room_wait > worst) worst = room_wait;
    end
    return own + worst;
  endfunction

  initial begin
    longint need, held, margin_min;
    int margin_at_n, margin_at_m, margin_at_share;
    margin_min = 64'h7fff_ffff;
    margin_at_n = 0;
    margin_at_m = 0;
    margin_at_share = 0;
    for (int share = 0; share < 2; share++) begin
      for (int log2m = LOG2N_MIN; log2m <= LOG2N_MAX; log2m++) begin
        longint num, den;
        queue_cost(log2m, share, num, den);
        $display("unload tables: share %s, N_min %0d, %0d/%0d port cycles a beat",
                 share ? "on" : "off", 1 << log2m, num, den);
        for (int log2n = log2m; log2n <= LOG2N_MAX; log2n++) begin
          need = model_unload(log2n, log2m, share);
          held = longint'(charged_unload(LOG2N_W'(log2n), 1'b1, LOG2N_W'(log2m), share[0]));
          checked++;
          if (held < need) begin
            errors++;
            $display(
                "unload tables: ERROR share %s, N_min %0d, N %0d: charge %0d below the model's %0d",
                share ? "on" : "off", 1 << log2m, 1 << log2n, held, need);
          end
          if (held - need < margin_min) begin
            margin_min = held - need;
            margin_at_n = log2n;
            margin_at_m = log2m;
            margin_at_share = share;
          end
          if (charged_unload(
                  LOG2N_W'(log2n), 1'b0, LOG2N_W'(log2m), share[0]
              ) != (1 << log2n) / 8) begin
            errors++;
            $display("unload tables: ERROR trace unload of %0d points is not N/8", 1 << log2n);
          end
        end
      end
    end
    $display(
        "RESULT unload_table_margin %0d cycles, the least of the charge over the model (N %0d, N_min %0d, share %s, target at least 0)",
        margin_min, 1 << margin_at_n, 1 << margin_at_m, margin_at_share ? "on" : "off");

    // Run the closed-form model and the beat-by-beat queue model on the package
    foreach (MODEL_RUNS[k]) begin
      int rc;
      $display("unload tables: %s", MODEL_RUNS[k]);
      $fflush();
      rc = $system(MODEL_RUNS[k]);
      checked++;
      if (rc != 0) begin
        errors++;
        $display("unload tables: ERROR '%s' exited with %0d", MODEL_RUNS[k], rc);
      end
    end

    if (errors == 0)
      $display("TEST PASSED unload tables: %0d charges and model runs cover the model", checked);
    else $display("TEST FAILED unload tables: %0d errors", errors);
    $finish;
  end
endmodule
