// Twiddle generator

module hth_twiddle
  import hth_pkg::*;
  import hth_engine_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_clear,
    input  logic                 i_advance,
    input  logic  [TW_CNT_W-1:0] i_step,
    input  logic  [TW_CNT_W-1:0] i_half,
    output twid_t [NUM_TWID-1:0] o_twid
);

  localparam int unsigned QUARTER = 2048;
  localparam int unsigned OCTANT = 1024;

  logic [TW_CNT_W-1:0] base_r;
  logic [TW_CNT_W-1:0] base_step;
  logic [TW_CNT_W-1:0] base_nxt;
  logic [1:0][NUM_TWID-1:0][TW_IDX_W-1:0] index;
  logic [1:0][NUM_TWID-1:0][TW_OCT_W-1:0] fold;
  logic [1:0][NUM_TWID-1:0] swap;
  logic [NUM_TWID-1:0][TW_OCT_W-1:0] fold_r;
  logic [NUM_TWID-1:0] swap_r;
  logic [NUM_TWID-1:0][1:0] quad_r;
  logic [NUM_TWID-1:0][TW_ROM_W-1:0] entry;
  logic [NUM_TWID-1:0][TW_ROM_W-1:0] entry_r;
  logic [NUM_TWID-1:0] swap_rom_r;
  logic [NUM_TWID-1:0][1:0] quad_rom_r;
  twid_t [NUM_TWID-1:0] twid_nxt;
  twid_t [NUM_TWID-1:0] twid_r;

  // Advance the base index n * 8192 / Ns once per group
  assign base_step = base_r + i_step;

  always_comb begin
    base_nxt = base_r;
    if (i_clear) begin
      base_nxt = '0;
    end else if (i_advance) begin
      base_nxt = base_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= '0;
    end else begin
      base_r <= base_nxt;
    end
  end

  // Form k * a for k = 1..3 and both butterflies, from the held and the stepped base
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int b = 0; b < 2; b++) begin
        logic [TW_IDX_W-1:0] a;
        a = TW_IDX_W'(c[0] ? base_step : base_r) | (b[0] ? TW_IDX_W'(i_half) : '0);
        index[c][b] = a;
        index[c][2+b] = a << 1;
        index[c][4+b] = a + (a << 1);
      end
    end
  end

  // Fold each index onto the octant table
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < NUM_TWID; i++) begin
        logic [TW_OCT_W-1:0] offset;
        offset = index[c][i][TW_OCT_W-1:0];
        swap[c][i] = (32'(offset) > OCTANT);
        fold[c][i] = swap[c][i] ? TW_OCT_W'(QUARTER - 32'(offset)) : offset;
      end
    end
  end

  // Pick the stepped fold only at the end, because the advance comes late from the stage-1
  // stream. In a clear cycle the held fold is stale and is refreshed in the next cycle.
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TWID; i++) begin
      fold_r[i] <= fold[i_advance][i];
      swap_r[i] <= swap[i_advance][i];
      quad_r[i] <= index[i_advance][i][TW_IDX_W-1:TW_OCT_W];
    end
  end

  // Look up the table
  for (genvar i = 0; i < NUM_TWID; i++) begin : g_rom
    hth_twiddle_rom u_rom (
        .i_index(fold_r[i]),
        .o_entry(entry[i])
    );
  end

  always_ff @(posedge i_clk) begin
    entry_r    <= entry;
    swap_rom_r <= swap_r;
    quad_rom_r <= quad_r;
  end

  // Restore the quadrant: (c,-s), (-s,-c), (-c,s), (s,c)
  always_comb begin
    for (int i = 0; i < NUM_TWID; i++) begin
      logic signed [TW_W-1:0] c;
      logic signed [TW_W-1:0] s;
      logic signed [TW_W-1:0] cos_v;
      logic signed [TW_W-1:0] sin_v;
      cos_v = TW_W'(entry_r[i][TW_ROM_W-1:TW_SIN_W]);
      sin_v = TW_W'(entry_r[i][TW_SIN_W-1:0]);
      c = swap_rom_r[i] ? sin_v : cos_v;
      s = swap_rom_r[i] ? cos_v : sin_v;
      unique case (quad_rom_r[i])
        2'd0: twid_nxt[i] = '{re: c, im: -s};
        2'd1: twid_nxt[i] = '{re: -s, im: -c};
        2'd2: twid_nxt[i] = '{re: -c, im: s};
        default: twid_nxt[i] = '{re: s, im: c};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    twid_r <= twid_nxt;
  end

  assign o_twid = twid_r;

`ifndef SYNTHESIS
  function automatic bit within_circle(twid_t t);
    longint re;
    longint im;
    re = longint'(t.re);
    im = longint'(t.im);
    return (re * re + im * im) <= longint'(TW_ONE) * longint'(TW_ONE);
  endfunction

  logic [NUM_TWID-1:0] twid_ok;
  always_comb begin
    for (int i = 0; i < NUM_TWID; i++) begin
      twid_ok[i] = within_circle(twid_r[i]);
    end
  end

  // The fold of a clear cycle is never used
  a_clear_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_advance ##1 !i_advance)
  else $error("hth_twiddle: advance in or right after a clear");

  a_magnitude :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &twid_ok)
  else $error("hth_twiddle: twiddle magnitude above one");
`endif

endmodule
