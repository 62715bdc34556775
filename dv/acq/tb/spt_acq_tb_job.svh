// Job settings and their registers

class acq_job_cfg;
  rand bit          bank;
  rand bit [3:0]    m;
  rand bit [13:0]   code_len;
  rand bit [31:0]   code_step;
  rand bit [3:0]    log_n;
  rand bit          padded;
  rand bit [7:0]    blocks;
  rand bit [9:0]    bin_count;
  rand bit [31:0]   f0;
  rand bit [31:0]   df;
  rand bit [31:0]   drift0;
  rand bit [31:0]   drift_step;
  rand bit [15:0]   scale_code;
  rand bit [15:0]   scale_data;
  rand bit [15:0]   scale_inv;
  rand bit [4:0]    mul_shift;
  rand bit [3:0]    pwr_shift;
  rand bit [15:0]   thr;
  rand bit [7:0]    excl;
  rand bit [15:0]   tag;

  function new();
    code_len = 1023;
    code_step = 32'hFFC0_0000;
    log_n = 10;
    blocks = 1;
    bin_count = 1;
    scale_code = 16'h5555;
    scale_data = 16'h5555;
    scale_inv = 16'h5555;
    mul_shift = 9;
    pwr_shift = 4;
    thr = 16'h0800;
    excl = 4;
  endfunction

  function int unsigned n();
    return 1 << log_n;
  endfunction

  function int unsigned l();
    return padded ? 2 << log_n : 1 << log_n;
  endfunction

  // Snapshot samples that the job reads
  function int unsigned span();
    return padded ? (int'(blocks) + 1) << log_n : int'(blocks) << log_n;
  endfunction

  function logic [31:0] reg_code();
    return {2'b00, code_len, 8'h00, m, 3'b000, bank};
  endfunction

  function logic [31:0] reg_size();
    return {6'd0, bin_count, blocks, 3'b000, padded, log_n};
  endfunction

  function logic [31:0] reg_scale_fwd();
    return {scale_data, scale_code};
  endfunction

  function logic [31:0] reg_scale_inv();
    return {4'h0, pwr_shift, 3'b000, mul_shift, scale_inv};
  endfunction

  function logic [31:0] reg_detect();
    return {8'h00, excl, thr};
  endfunction

  function job_t to_job();
    job_t j;
    j = '0;
    j.tag = tag;
    j.bank = bank;
    j.m = m;
    j.code_len = code_len;
    j.code_step = code_step;
    j.log_n = LOG_N_W'(log_n);
    j.padded = padded;
    j.blocks = blocks;
    j.bin_count = bin_count;
    j.f0 = f0;
    j.df = df;
    j.drift0 = drift0;
    j.drift_step = drift_step;
    j.scale_code = scale_code;
    j.scale_data = scale_data;
    j.scale_inv = scale_inv;
    j.mul_shift = mul_shift;
    j.pwr_shift = pwr_shift;
    j.thr = thr;
    j.excl = excl;
    return j;
  endfunction

  function acq_job_cfg copy();
    acq_job_cfg c;
    c = new();
    c.bank = bank;
    c.m = m;
    c.code_len = code_len;
    c.code_step = code_step;
    c.log_n = log_n;
    c.padded = padded;
    c.blocks = blocks;
    c.bin_count = bin_count;
    c.f0 = f0;
    c.df = df;
    c.drift0 = drift0;
    c.drift_step = drift_step;
    c.scale_code = scale_code;
    c.scale_data = scale_data;
    c.scale_inv = scale_inv;
    c.mul_shift = mul_shift;
    c.pwr_shift = pwr_shift;
    c.thr = thr;
    c.excl = excl;
    c.tag = tag;
    return c;
  endfunction

  // Refusal cause that the rules give against a snapshot of snap_len samples
  function refuse_e refusal(int unsigned n_max, int unsigned snap_len);
    if (m[0] || m > M_MAX) return REFUSE_CONFIG;
    if (code_len == 0 || code_len > MAX_CODE_LEN) return REFUSE_CONFIG;
    if (code_step == 0) return REFUSE_CONFIG;
    if (log_n < LOG_N_MIN || (1 << log_n) > n_max) return REFUSE_CONFIG;
    if (blocks == 0 || bin_count == 0 || excl == 0) return REFUSE_CONFIG;
    if (span() > snap_len) return REFUSE_CONFIG;
    return REFUSE_NONE;
  endfunction

  function string describe();
    return $sformatf("tag %04h bank %0d M %0d code %0d step %08h N %0d %s K %0d B %0d F0 %08h DF %08h drift %08h+%08h scale %04h/%04h/%04h mul %0d pwr %0d thr %04h excl %0d",
                     tag, bank, m, code_len, code_step, 1 << log_n, padded ? "padded" : "plain", blocks, bin_count, f0,
                     df, drift0, drift_step, scale_code, scale_data, scale_inv, mul_shift, pwr_shift, thr, excl);
  endfunction
endclass
