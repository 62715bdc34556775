// Acquisition FFT model self-test and dump

module tb_acq_fft_model;
  import spt_acq_fft_model_pkg::*;

  int errors = 0;
  int checks = 0;

  task automatic check(input string what, input longint got, input longint want);
    checks++;
    if (got != want) begin
      $display("MISMATCH %s: got %0d, want %0d", what, got, want);
      errors++;
    end
  endtask

  task automatic group(input string name);
    $display("model selftest: %s (%0d checks so far, %0d errors)", name, checks, errors);
  endtask

  function automatic real magnitude(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int signed_range(input int limit);
    return int'($urandom_range(2 * limit)) - limit;
  endfunction

  // Random frame of amplitude limit
  function automatic void random_frame(ref cplx_t a[], input int n, input int limit);
    a = new[1 << n];
    foreach (a[i]) begin
      a[i].re = signed_range(limit);
      a[i].im = signed_range(limit);
    end
  endfunction

  // Write one transform, input and output, for the NumPy check
  function automatic void dump_frame(input int fd, input string form, input int n,
                                     input logic [15:0] mask, input int limit);
    cplx_t data[];
    cplx_t result[];
    int saturations;
    random_frame(data, n, limit);
    result = data;
    if (form == "inverse") saturations = fft_inverse(result, n, mask);
    else saturations = fft_forward(result, n, mask);
    $fdisplay(fd, "frame %s %0d %04h %0d", form, n, mask, saturations);
    foreach (data[i]) begin
      $fdisplay(fd, "%0d %0d %0d %0d", data[i].re, data[i].im, result[i].re, result[i].im);
    end
  endfunction

  function automatic void dump_multiply(input int fd, input int count, input int shift,
                                        input int limit);
    cplx_t spectrum[];
    cplx_t code[];
    cplx_t product[];
    int saturations;
    random_frame(spectrum, 10, limit);
    random_frame(code, 10, limit);
    spectrum = new[count] (spectrum);
    code = new[count] (code);
    product = spectrum;
    saturations = conj_multiply(product, code, shift);
    $fdisplay(fd, "multiply %0d %0d %0d", count, shift, saturations);
    foreach (product[i]) begin
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", spectrum[i].re, spectrum[i].im, code[i].re,
                code[i].im, product[i].re, product[i].im);
    end
  endfunction

  initial begin
    int tre;
    int tim;
    int saturations;
    string dump_path;
    cplx_t a[];
    cplx_t b[];

    // Twiddles worked out by hand from the specification
    group("twiddles");
    twiddle(0, tre, tim);
    check("T(0).re", tre, 8192);
    check("T(0).im", tim, 0);
    twiddle(16384, tre, tim);
    check("T(16384).re", tre, 0);
    check("T(16384).im", tim, -8192);
    twiddle(32768, tre, tim);
    check("T(32768).re", tre, -8192);
    check("T(32768).im", tim, 0);
    twiddle(8192, tre, tim);
    check("T(8192).re", tre, 5793);
    check("T(8192).im", tim, -5792);
    twiddle(49152, tre, tim);
    check("T(49152).re", tre, 0);
    check("T(49152).im", tim, 8192);
    twiddle(256, tre, tim);
    check("T(256).re", tre, 8190);
    check("T(256).im", tim, -201);
    for (int e = 0; e < 65536; e += 37) begin
      real angle;
      angle = 6.283185307179586 * e / 65536.0;
      twiddle(e, tre, tim);
      if (magnitude(tre - 8192.0 * $cos(angle)) > 0.9 || magnitude(tim + 8192.0 * $sin(angle)) > 0.9) begin
        $display("MISMATCH T(%0d) = (%0d, %0d) is far from exp(-j angle)", e, tre, tim);
        errors++;
      end
      checks++;
    end

    group("bit reversal");
    check("bitrev(1, 10)", bitrev(1, 10), 512);
    check("bitrev(3, 11)", bitrev(3, 11), 1536);
    check("bitrev(0x1234, 16)", bitrev(32'h1234, 16), 32'h2C48);
    check("bitrev(bitrev(777, 13), 13)", bitrev(bitrev(777, 13), 13), 777);

    // An impulse at 0 gives a flat spectrum, and a flat spectrum an impulse
    group("impulses");
    for (int n = 10; n <= 16; n++) begin
      a = new[1 << n];
      foreach (a[i]) a[i] = '{0, 0};
      a[0] = '{1234, -567};
      saturations = fft_forward(a, n, 16'h0000);
      check($sformatf("forward impulse n=%0d saturations", n), saturations, 0);
      foreach (a[i]) begin
        if (a[i].re != 1234 || a[i].im != -567) begin
          check($sformatf("forward impulse n=%0d value %0d", n, i), a[i].re, 1234);
          break;
        end
      end
      foreach (a[i]) a[i] = '{1000, 24};
      saturations = fft_inverse(a, n, 16'hFFFF);
      check($sformatf("inverse flat n=%0d saturations", n), saturations, 0);
      check($sformatf("inverse flat n=%0d lag 0 re", n), a[0].re, 1000);
      check($sformatf("inverse flat n=%0d lag 0 im", n), a[0].im, 24);
      for (int i = 1; i < (1 << n); i++) begin
        if (a[i].re != 0 || a[i].im != 0) begin
          check($sformatf("inverse flat n=%0d lag %0d re", n, i), a[i].re, 0);
          break;
        end
      end
    end

    // Full-scale DC clips once for every sum on its way to bin 0
    group("saturation counts");
    for (int n = 10; n <= 12; n++) begin
      a = new[1 << n];
      foreach (a[i]) a[i] = '{32767, 0};
      saturations = fft_forward(a, n, 16'h0000);
      check($sformatf("full-scale DC n=%0d saturations", n), saturations, (1 << n) - 1);
      check($sformatf("full-scale DC n=%0d bin 0", n), a[0].re, 32767);
      foreach (a[i]) a[i] = '{32767, 0};
      saturations = fft_forward(a, n, 16'hFFFF);
      check($sformatf("full-scale DC n=%0d halved saturations", n), saturations, 0);
      check($sformatf("full-scale DC n=%0d halved bin 0", n), a[0].re, 32767);
    end

    // The rotation clips -(-32768)
    a = new[1024];
    foreach (a[i]) a[i] = '{0, 0};
    a[768] = '{-32768, 0};
    saturations = fft_forward(a, 10, 16'h03FF);
    check("rotation of -32768 halved", saturations, 0);
    a = new[1024];
    foreach (a[i]) a[i] = '{0, 0};
    a[256] = '{-32768, 0};
    saturations = fft_forward(a, 10, 16'h0000);
    check("rotation of -32768 clips at least once", saturations > 0, 1);

    // Conjugate multiply worked out by hand
    group("multiply");
    a = new[4];
    b = new[4];
    a[0] = '{3, 4};
    b[0] = '{1, 2};
    a[1] = '{32767, 32767};
    b[1] = '{32767, -32767};
    a[2] = '{-32768, -32768};
    b[2] = '{-32768, -32768};
    a[3] = '{5, -7};
    b[3] = '{-3, 2};
    saturations = conj_multiply(a, b, 1);
    check("multiply 0 re", a[0].re, 6);
    check("multiply 0 im", a[0].im, -1);
    check("multiply 1 re", a[1].re, 0);
    check("multiply 1 im", a[1].im, 32767);
    check("multiply 2 re", a[2].re, 32767);
    check("multiply 2 im", a[2].im, 0);
    check("multiply 3 re", a[3].re, -14);
    check("multiply 3 im", a[3].im, 6);
    check("multiply saturations", saturations, 2);

    // Forward then inverse of a frame gives the frame back, scaled by the shifted stages
    group("round trip");
    for (int n = 10; n <= 12; n++) begin
      cplx_t original[];
      int worst;
      random_frame(a, n, 16);
      original = a;
      saturations = fft_forward(a, n, 16'h0000);
      saturations += fft_inverse(a, n, 16'hFFFF);
      check($sformatf("round trip n=%0d saturations", n), saturations, 0);
      worst = 0;
      foreach (a[i]) begin
        if (magnitude(a[i].re - original[i].re) > worst) worst = int'(magnitude(a[i].re - original[i].re));
        if (magnitude(a[i].im - original[i].im) > worst) worst = int'(magnitude(a[i].im - original[i].im));
      end
      $display("model selftest: round trip n=%0d largest error %0d", n, worst);
      check($sformatf("round trip n=%0d error within 2", n), worst <= 2, 1);
    end

    // Frames for the NumPy check
    if ($value$plusargs("DUMP=%s", dump_path)) begin
      int fd;
      fd = $fopen(dump_path, "w");
      if (fd == 0) begin
        $display("TEST FAILED: cannot write %s", dump_path);
        $finish;
      end
      group($sformatf("dump to %s", dump_path));
      for (int f = 0; f < 2; f++) begin
        string form;
        form = (f == 0) ? "forward" : "inverse";
        for (int n = 10; n <= 16; n++) begin
          logic [15:0] mask;
          mask = 16'($urandom);
          dump_frame(fd, form, n, 16'hFFFF, 16000);
          dump_frame(fd, form, n, 16'h5555, 12000 >> (n / 2));
          dump_frame(fd, form, n, mask, 100 + $urandom_range(20000));
          $display("model selftest: dumped %s n=%0d", form, n);
        end
        dump_frame(fd, form, 10, 16'h0000, 32768);
        dump_frame(fd, form, 11, 16'h0F0F, 32768);
      end
      for (int shift = 0; shift < 32; shift += 3) begin
        dump_multiply(fd, 256, shift, 32768);
      end
      $fclose(fd);
    end

    $display("model selftest: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
