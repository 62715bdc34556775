// Acquisition FFT reference model

package spt_acq_fft_model_pkg;

  typedef struct {
    int re;
    int im;
  } cplx_t;

  localparam int EXPONENTS = 65536;
  localparam int COARSE_STEPS = 256;
  localparam int FINE_STEPS = 65536;
  localparam int TABLE_SCALE = 32768;
  localparam int SAMPLE_MAX = 32767;
  localparam int SAMPLE_MIN = -32768;
  localparam int TWIDDLE_SHIFT = 13;
  localparam longint TWIDDLE_ROUND = 64'sd1 <<< (TWIDDLE_SHIFT - 1);
  localparam int PRODUCT_SHIFT = 17;
  localparam longint PRODUCT_ROUND = 64'sd1 <<< (PRODUCT_SHIFT - 1);
  localparam real TWO_PI = 6.283185307179586476925;

  function automatic int unsigned bitrev(input int unsigned i, input int n);
    int unsigned result;
    result = 0;
    for (int b = 0; b < n; b++) begin
      result = (result << 1) | ((i >> b) & 1);
    end
    return result;
  endfunction

  // Round half away from zero
  function automatic int round_away(input real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  // Clip to 16 bits and note the clip
  function automatic int sat16(input longint value, inout bit clipped);
    if (value > longint'(SAMPLE_MAX)) begin
      clipped = 1'b1;
      return SAMPLE_MAX;
    end
    if (value < longint'(SAMPLE_MIN)) begin
      clipped = 1'b1;
      return SAMPLE_MIN;
    end
    return int'(value);
  endfunction

  // Twiddle table, filled on first use
  class twiddle_table;
    static int re[EXPONENTS];
    static int im[EXPONENTS];
    static bit ready = 1'b0;

    // Build the product table from the coarse and fine tables
    static function void build();
      int coarse_re[COARSE_STEPS];
      int coarse_im[COARSE_STEPS];
      int fine_re[COARSE_STEPS];
      int fine_im[COARSE_STEPS];
      longint product_re;
      longint product_im;
      int r;
      int m;

      for (int k = 0; k < COARSE_STEPS; k++) begin
        coarse_re[k] = round_away(TABLE_SCALE * $cos(TWO_PI * k / COARSE_STEPS));
        coarse_im[k] = round_away(-TABLE_SCALE * $sin(TWO_PI * k / COARSE_STEPS));
        fine_re[k] = round_away(TABLE_SCALE * $cos(TWO_PI * k / FINE_STEPS));
        fine_im[k] = round_away(-TABLE_SCALE * $sin(TWO_PI * k / FINE_STEPS));
      end

      for (int e = 0; e < EXPONENTS; e++) begin
        r = e >> 8;
        m = e & 255;
        product_re = longint'(coarse_re[r]) * fine_re[m] - longint'(coarse_im[r]) * fine_im[m];
        product_im = longint'(coarse_re[r]) * fine_im[m] + longint'(coarse_im[r]) * fine_re[m];
        re[e] = int'((product_re + PRODUCT_ROUND) >>> PRODUCT_SHIFT);
        im[e] = int'((product_im + PRODUCT_ROUND) >>> PRODUCT_SHIFT);
      end
      ready = 1'b1;
    endfunction

    static function void lookup(input int e, output int tre, output int tim);
      if (!ready) build();
      tre = re[e & (EXPONENTS - 1)];
      tim = im[e & (EXPONENTS - 1)];
    endfunction
  endclass

  function automatic void twiddle(input int e, output int tre, output int tim);
    twiddle_table::lookup(e, tre, tim);
  endfunction

  // Multiply one value by T(e) or its conjugate
  function automatic int rotate_value(inout cplx_t value, input int e, input bit conjugate);
    int tre;
    int tim;
    longint yre;
    longint yim;
    bit clipped;
    twiddle(e, tre, tim);
    if (conjugate) tim = -tim;
    yre = longint'(value.re) * tre - longint'(value.im) * tim;
    yim = longint'(value.re) * tim + longint'(value.im) * tre;
    clipped = 1'b0;
    value.re = sat16((yre + TWIDDLE_ROUND) >>> TWIDDLE_SHIFT, clipped);
    value.im = sat16((yim + TWIDDLE_ROUND) >>> TWIDDLE_SHIFT, clipped);
    return int'(clipped);
  endfunction

  // Butterflies of span 2^x
  function automatic int butterfly_stage(ref cplx_t a[], input int n, input int x, input bit halve);
    int span;
    int i;
    int sum_re;
    int sum_im;
    int diff_re;
    int diff_im;
    int saturations;
    bit clipped;
    span = 1 << x;
    saturations = 0;
    for (int base = 0; base < (1 << n); base += 2 * span) begin
      for (int k = 0; k < span; k++) begin
        i = base + k;
        sum_re = a[i].re + a[i + span].re;
        sum_im = a[i].im + a[i + span].im;
        diff_re = a[i].re - a[i + span].re;
        diff_im = a[i].im - a[i + span].im;
        if (halve) begin
          sum_re = (sum_re + 1) >>> 1;
          sum_im = (sum_im + 1) >>> 1;
          diff_re = (diff_re + 1) >>> 1;
          diff_im = (diff_im + 1) >>> 1;
        end
        clipped = 1'b0;
        a[i].re = sat16(longint'(sum_re), clipped);
        a[i].im = sat16(longint'(sum_im), clipped);
        saturations += int'(clipped);
        clipped = 1'b0;
        a[i + span].re = sat16(longint'(diff_re), clipped);
        a[i + span].im = sat16(longint'(diff_im), clipped);
        saturations += int'(clipped);
      end
    end
    return saturations;
  endfunction

  // Rotation by -j (forward) or +j (inverse) where bits x and x-1 are set
  function automatic int quarter_stage(ref cplx_t a[], input int n, input int x, input bit inverse);
    int pair;
    int old_re;
    int saturations;
    bit clipped;
    pair = 3 << (x - 1);
    saturations = 0;
    for (int i = 0; i < (1 << n); i++) begin
      if ((i & pair) == pair) begin
        old_re = a[i].re;
        clipped = 1'b0;
        if (inverse) begin
          a[i].re = sat16(-longint'(a[i].im), clipped);
          a[i].im = old_re;
        end else begin
          a[i].re = a[i].im;
          a[i].im = sat16(-longint'(old_re), clipped);
        end
        saturations += int'(clipped);
      end
    end
    return saturations;
  endfunction

  // Twiddles after (forward) or before (inverse) an even stage
  function automatic int twiddle_stage(ref cplx_t a[], input int n, input int x, input bit inverse);
    int k1;
    int k2;
    int n3;
    int e;
    int saturations;
    cplx_t value;
    saturations = 0;
    for (int i = 0; i < (1 << n); i++) begin
      k1 = (i >> (x + 1)) & 1;
      k2 = (i >> x) & 1;
      n3 = i & ((1 << x) - 1);
      e = (n3 * (k1 + 2 * k2)) << (14 - x);
      if (e != 0) begin
        value = a[i];
        saturations += rotate_value(value, e, inverse);
        a[i] = value;
      end
    end
    return saturations;
  endfunction

  function automatic bit size_ok(input int size, input int n, input string what);
    if (n < 1 || n > 16 || size != (1 << n)) begin
      $error("%s: %0d values for n = %0d", what, size, n);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int fft_forward(ref cplx_t a[], input int n, input logic [15:0] mask);
    int saturations;
    if (!size_ok(a.size(), n, "fft_forward")) return -1;
    saturations = 0;
    for (int x = n - 1; x >= 0; x--) begin
      saturations += butterfly_stage(a, n, x, mask[n - 1 - x] === 1'b1);
      if (x % 2 == 1) saturations += quarter_stage(a, n, x, 1'b0);
      else saturations += twiddle_stage(a, n, x, 1'b0);
    end
    return saturations;
  endfunction

  function automatic int fft_inverse(ref cplx_t a[], input int n, input logic [15:0] mask);
    int saturations;
    if (!size_ok(a.size(), n, "fft_inverse")) return -1;
    saturations = 0;
    for (int x = 0; x < n; x++) begin
      if (x % 2 == 1) saturations += quarter_stage(a, n, x, 1'b1);
      else saturations += twiddle_stage(a, n, x, 1'b1);
      saturations += butterfly_stage(a, n, x, mask[x] === 1'b1);
    end
    return saturations;
  endfunction

  function automatic int conj_multiply(ref cplx_t d[], const ref cplx_t c[], input int shift);
    longint product_re;
    longint product_im;
    longint round_add;
    int saturations;
    bit clipped;
    if (d.size() != c.size()) begin
      $error("conj_multiply: %0d values against %0d", d.size(), c.size());
      return -1;
    end
    round_add = (shift > 0) ? (64'sd1 <<< (shift - 1)) : 64'sd0;
    saturations = 0;
    foreach (d[i]) begin
      product_re = longint'(d[i].re) * c[i].re + longint'(d[i].im) * c[i].im;
      product_im = longint'(d[i].im) * c[i].re - longint'(d[i].re) * c[i].im;
      clipped = 1'b0;
      d[i].re = sat16((product_re + round_add) >>> shift, clipped);
      d[i].im = sat16((product_im + round_add) >>> shift, clipped);
      saturations += int'(clipped);
    end
    return saturations;
  endfunction

endpackage
