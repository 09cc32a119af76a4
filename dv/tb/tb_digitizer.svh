// Digitizer model

typedef enum int {
  PAT_RANDOM,
  PAT_TONE,
  PAT_VECTOR,
  PAT_RAMP,
  PAT_FULL_SCALE
} tb_pattern_e;

typedef enum int {
  TS_GLOBAL,
  TS_CHANNEL
} tb_stamp_e;

class tb_chan_cfg;
  rand int unsigned period;
  rand int unsigned gap_pct;
  rand tb_pattern_e pattern;
  rand int unsigned amplitude;
  rand int unsigned noise;
  rand int unsigned tone_milli;
  rand tb_stamp_e stamp_mode;
  rand bit [63:0] stamp_base;
  rand int unsigned stamp_step;
  bit [31:0] vector[$];

  constraint c_rate {
    period inside {[1 : 16]};
    gap_pct inside {[0 : 30]};
  }
  constraint c_signal {
    amplitude inside {[1 : 32767]};
    noise inside {[0 : 64]};
    tone_milli inside {[1 : 499]};
    stamp_step inside {[1 : 5]};
    pattern != PAT_VECTOR;
  }

  function new();
    period = 1;
    gap_pct = 0;
    pattern = PAT_RANDOM;
    amplitude = 20000;
    noise = 0;
    tone_milli = 37;
    stamp_mode = TS_GLOBAL;
    stamp_base = 0;
    stamp_step = 1;
  endfunction
endclass

class tb_digitizer;
  virtual tb_stream_if vif;
  tb_chan_cfg cfg[8];
  bit on[8];
  int unsigned limit[8];
  bit [31:0] data[8][$];
  bit [63:0] stamp[8][$];
  longint unsigned taken_at[8][$];
  longint unsigned offered[8];
  longint unsigned cycle = 0;
  bit [63:0] stamp_counter = 0;
  longint unsigned due[8];
  int unsigned last_ch = 7;
  bit beat_valid = 0;
  int unsigned beat_ch;
  bit [31:0] beat_data;
  bit [63:0] beat_stamp;
  real phase[8];

  // A second signal for a span of offered samples
  tb_chan_cfg alt[8];
  longint unsigned alt_from[8];
  longint unsigned alt_until[8];

  function new(virtual tb_stream_if vif);
    this.vif = vif;
    for (int ch = 0; ch < 8; ch++) begin
      cfg[ch] = new();
      on[ch] = 0;
      limit[ch] = 0;
      offered[ch] = 0;
      due[ch] = 0;
      phase[ch] = 0.0;
      alt[ch] = null;
      alt_from[ch] = 0;
      alt_until[ch] = 0;
    end
  endfunction

  // Send another signal for count samples, starting after skip more offered samples
  function void burst(int ch, tb_chan_cfg signal, longint unsigned skip, longint unsigned count);
    alt[ch] = signal;
    alt_from[ch] = offered[ch] + skip;
    alt_until[ch] = alt_from[ch] + count;
  endfunction

  function void end_burst(int ch);
    alt[ch] = null;
  endfunction

  // Idle the port and its clocking outputs alike, because Verilator drives a clocking
  // output only when its value changes
  function void idle();
    vif.tvalid = 0;
    vif.tdata  = '0;
    vif.tdest  = '0;
    vif.tuser  = '0;
    vif.cb.tvalid <= 0;
    vif.cb.tdata <= '0;
    vif.cb.tdest <= '0;
    vif.cb.tuser <= '0;
  endfunction

  // Start a channel, optionally stopping after count samples
  function void start(int ch, int unsigned count = 0);
    limit[ch] = count;
    due[ch] = cycle;
    on[ch] = 1;
  endfunction

  function void stop(int ch);
    on[ch] = 0;
  endfunction

  function void stop_all();
    for (int ch = 0; ch < 8; ch++) on[ch] = 0;
  endfunction

  function void forget(int ch);
    data[ch].delete();
    stamp[ch].delete();
    taken_at[ch].delete();
  endfunction

  function int unsigned accepted(int ch);
    return data[ch].size();
  endfunction

  function bit busy(int ch);
    return beat_valid && beat_ch == ch;
  endfunction

  // Wait until the channel has no beat on the port
  task automatic wait_quiet(int ch);
    while (busy(ch) || on[ch]) @(vif.cb);
    repeat (2) @(vif.cb);
  endtask

  static function int clip16(real value);
    int v = $rtoi(value < 0.0 ? value - 0.5 : value + 0.5);
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    return v;
  endfunction

  function bit [31:0] make_sample(int ch);
    longint unsigned n = offered[ch];
    tb_chan_cfg c = alt[ch] != null && n >= alt_from[ch] && n < alt_until[ch] ? alt[ch] : cfg[ch];
    int i_part, q_part;
    case (c.pattern)
      PAT_TONE: begin
        real a = 6.283185307179586 * (real'(c.tone_milli) / 1000.0) * real'(n) + phase[ch];
        i_part = clip16(
            real'(c.amplitude) * $cos(a) + real'($urandom_range(0, 2 * c.noise)) - real'(c.noise));
        q_part = clip16(
            real'(c.amplitude) * $sin(a) + real'($urandom_range(0, 2 * c.noise)) - real'(c.noise));
      end
      PAT_VECTOR: begin
        return c.vector[n%c.vector.size()];
      end
      PAT_RAMP: begin
        i_part = int'(n[15:0]) - 32768;
        q_part = 32767 - int'(n[15:0]);
      end
      PAT_FULL_SCALE: begin
        i_part = n[0] ? 32767 : -32768;
        q_part = n[1] ? -32768 : 32767;
      end
      default: begin
        i_part = int'($urandom_range(0, 2 * c.amplitude)) - int'(c.amplitude);
        q_part = int'($urandom_range(0, 2 * c.amplitude)) - int'(c.amplitude);
      end
    endcase
    return {i_part[15:0], q_part[15:0]};
  endfunction

  // Pick the next channel round robin among those that are due
  function int pick();
    for (int k = 1; k <= 8; k++) begin
      int ch = (last_ch + k) % 8;
      if (on[ch] && due[ch] <= cycle) return ch;
    end
    return -1;
  endfunction

  task automatic run();
    forever begin
      @(vif.cb);
      cycle++;
      stamp_counter++;

      // Log the beat taken at this edge
      if (beat_valid && vif.cb.tready) begin
        data[beat_ch].push_back(beat_data);
        stamp[beat_ch].push_back(beat_stamp);
        taken_at[beat_ch].push_back(cycle);
        beat_valid = 0;
      end

      // Offer the next beat
      if (!beat_valid) begin
        int ch = pick();
        if (ch >= 0) begin
          tb_chan_cfg c = cfg[ch];
          beat_ch = ch;
          beat_data = make_sample(ch);
          beat_stamp = c.stamp_mode == TS_GLOBAL ? stamp_counter :
              c.stamp_base + 64'(offered[ch]) * 64'(c.stamp_step);
          beat_valid = 1;
          offered[ch]++;
          last_ch = ch;
          due[ch] = cycle + c.period;
          if (c.gap_pct != 0 && $urandom_range(0, 99) < c.gap_pct)
            due[ch] += $urandom_range(1, 3 * c.period);
          if (limit[ch] != 0) begin
            limit[ch]--;
            if (limit[ch] == 0) on[ch] = 0;
          end
        end
      end
      vif.cb.tvalid <= beat_valid;
      if (beat_valid) begin
        vif.cb.tdest <= 3'(beat_ch);
        vif.cb.tdata <= beat_data;
        vif.cb.tuser <= beat_stamp;
      end
    end
  endtask

  // Drop the pending beat when the block is reset
  function void abandon();
    beat_valid = 0;
  endfunction
endclass
