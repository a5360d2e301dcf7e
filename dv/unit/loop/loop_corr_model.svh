// Correlator response of one L1 C/A channel, for closed-loop runs of the loop.
//
// We keep the truth as a residual against the prediction, so that the large
// prediction phase cancels exactly and only the offset part of the carrier NCO
// has to be integrated. The offset part and the code NCO follow the NCO rules
// bit for bit at block granularity. Corrections are looked up at every block
// start and applied by the correlator's rule, on time or late.

class loop_corr_model;

  localparam real FS = 20.46e6;
  localparam longint CODE_LEN = 1023;
  localparam longint G_NOM = 64'd54975581389;
  localparam longint K_AID = 64'd713968589;
  localparam real TWO_64 = 18446744073709551616.0;
  localparam real PI = 3.14159265358979323846;

  // scenario
  real cn0_dbhz;
  real sigma;
  real amp;
  real spacing;
  real doppler;
  int sym_len;
  bit [127:0] words[int];

  // truth residual against the prediction
  real delta_phi;
  real delta_f;
  real tau;

  // NCO, offset part and code
  logic signed [127:0] phase_off;
  longint freq_pred;
  longint freq_off;
  longint rate_off;
  longint code_dll;
  longint code_rate;
  longint code_pos;
  longint sample;
  int period;

  // prediction step at a switch sample
  longint switch_sample;
  real switch_hz;
  bit switch_done;

  // run of the START, the channel's table entries as the lane's lookups see
  // them, and the last entry applied of each parity
  bit [7:0] channel_run;
  bit [191:0] table_entry[2];
  bit applied[2];
  bit [7:0] applied_seq[2];
  bit [31:0] applied_block[2];

  // last dump
  real mean_error;
  real mean_tau;

  function new(real cn0, real df0, real dphi0, real tau0, int sym, bit [7:0] run);
    cn0_dbhz = cn0;
    sigma = 1048576.0;
    amp = sigma * $sqrt(2.0 * (10.0 ** (cn0 / 10.0)) * (1023.0 / 1.023e6));
    spacing = 1.0;
    doppler = 1500.0;
    sym_len = sym;
    delta_phi = dphi0;
    delta_f = df0;
    tau = tau0;
    phase_off = '0;
    freq_pred = longint'(doppler / FS * TWO_64);
    freq_off = 0;
    rate_off = 0;
    code_dll = 0;
    code_pos = 0;
    sample = 0;
    period = 0;
    switch_sample = -1;
    switch_hz = 0.0;
    switch_done = 0;
    channel_run = run;
    for (int p = 0; p < 2; p++) begin
      table_entry[p] = '0;
      applied[p] = 0;
      applied_seq[p] = 0;
      applied_block[p] = 0;
    end
    code_rate = rate_now();
  endfunction

  function longint rate_now();
    logic signed [127:0] product;
    longint freq;
    freq = freq_pred + freq_off;
    product = $signed(freq) * $signed({64'd0, K_AID});
    return (G_NOM + longint'(product >>> 64) + code_dll) & ((longint'(1) << 40) - 1);
  endfunction

  // An entry the loop has written, in the table slot of its due block's parity
  function void offer(bit [191:0] entry);
    table_entry[entry[`CPG_CORR_BLOCK_LSB]] = entry;
  endfunction

  // Lookup at the first sample of block k, with the lane's rule. SEQ alone is not
  // enough to tell an entry already applied, because it counts the entries of both
  // parities and can come round to the same value within one parity.
  function bit take_correction(longint k, output bit late);
    bit [191:0] entry;
    bit [31:0] due;
    bit [31:0] lead;
    int p;
    p = int'(k & 1);
    entry = table_entry[p];
    due = entry[`CPG_CORR_BLOCK];
    lead = due - 32'(k);
    late = 0;
    if (entry[`CPG_CORR_RUN] != channel_run) return 0;
    if (applied[p] && entry[`CPG_CORR_SEQ] == applied_seq[p] && due == applied_block[p]) return 0;
    if (!lead[31] && lead != 0) return 0;

    freq_off = freq_off + longint'(entry[`CPG_CORR_DFREQ]);
    rate_off = rate_off + longint'($signed(entry[`CPG_CORR_DRATE]));
    code_dll = longint'(32'(code_dll + longint'($signed(entry[`CPG_CORR_DCODE]))));
    code_dll = longint'($signed(code_dll[31:0]));
    applied[p] = 1;
    applied_seq[p] = entry[`CPG_CORR_SEQ];
    applied_block[p] = due;
    late = (lead != 0);
    return 1;
  endfunction

  function bit data_bit(int q);
    int w;
    w = q >> 7;
    if (!words.exists(w)) return 0;
    return words[w][q%128];
  endfunction

  static function real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967296.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  static function real triangle(real v);
    real a;
    a = v < 0 ? -v : v;
    return a < 1.0 ? 1.0 - a : 0.0;
  endfunction

  function real phase_error();
    longint whole;
    bit [63:0] frac;
    whole = longint'(phase_off >>> 64);
    frac  = phase_off[63:0];
    return (delta_phi - real'(whole)) - real'(frac[63:11]) * (2.0 ** -53);
  endfunction

  // Next dump of channel ch, run rn; returns the dump word with the offset part
  function bit [751:0] next_dump(int ch, bit [7:0] rn, bit [17:0] flags);
    real re;
    real im;
    real err_sum;
    real tau_sum;
    longint start;
    longint n;
    longint steps;
    longint block_end;
    longint need;
    longint rate_step;
    longint pairs;
    real e0;
    real fres;
    real true_rate;
    int s;
    real g0i, g0q, g1i, g1q, g2i, g2q, gni, gnq, rho, w;
    bit [751:0] d;
    longint v[12];
    bit epoch;
    bit late;
    bit late_corr;

    re = 0.0;
    im = 0.0;
    err_sum = 0.0;
    tau_sum = 0.0;
    start = sample;
    epoch = 0;
    late_corr = 0;
    while (!epoch) begin
      if (sample % 1024 == 0) begin
        if (take_correction(sample >> 10, late)) late_corr |= late;
        code_rate = rate_now();
      end
      if (!switch_done && switch_sample >= 0 && sample == switch_sample) begin
        freq_pred = freq_pred + longint'(switch_hz / FS * TWO_64);
        delta_f = delta_f - switch_hz;
        switch_done = 1;
        code_rate = rate_now();
      end
      block_end = (sample | 1023) + 1;
      if (!switch_done && switch_sample > sample && switch_sample < block_end)
        block_end = switch_sample;
      need = CODE_LEN * (longint'(1) << 40) - code_pos;
      steps = (need + code_rate - 1) / code_rate;
      n = block_end - sample < steps ? block_end - sample : steps;

      // phase error and code error over this piece
      e0 = phase_error();
      fres = delta_f / FS - real'(freq_off) / TWO_64;
      for (int h = 0; h < 2; h++) begin
        real e;
        e = e0 + fres * real'(n) * (h == 0 ? 0.25 : 0.75);
        re += $cos(2.0 * PI * e) * real'(n) / 2.0;
        im += $sin(2.0 * PI * e) * real'(n) / 2.0;
        err_sum += e * real'(n) / 2.0;
      end
      true_rate = 0.05 + (doppler + delta_f) / 1540.0 / FS;
      tau_sum += (tau + 0.5 * real'(n) * (true_rate - real'(code_rate) / 1099511627776.0)) *
          real'(n);
      tau += real'(n) * (true_rate - real'(code_rate) / 1099511627776.0);

      // step the offset part and the code
      rate_step = rate_off >>> 8;
      pairs = (n * (n - 1)) / 2;
      phase_off = phase_off + 128'(n) * $signed(128'(freq_off)) +
          128'(pairs) * $signed(128'(rate_step));
      freq_off = freq_off + n * rate_step;
      delta_phi += real'(n) * delta_f / FS;
      code_pos = code_pos + n * code_rate;
      sample   = sample + n;
      if (n == steps) begin
        code_pos = code_pos - CODE_LEN * (longint'(1) << 40);
        epoch = 1;
      end
    end
    re = re / real'(sample - start);
    im = im / real'(sample - start);
    mean_error = err_sum / real'(sample - start);
    mean_tau = tau_sum / real'(sample - start);

    // response with noise; early, prompt and late noise share a part
    s = data_bit(period / sym_len) ? -1 : 1;
    rho = 1.0 - spacing / 2.0;
    w = $sqrt(1.0 - rho * rho);
    g0i = gauss();
    g0q = gauss();
    g1i = gauss();
    g1q = gauss();
    g2i = gauss();
    g2q = gauss();
    gni = gauss();
    gnq = gauss();
    v[0] = 0;
    v[1] = 0;
    v[2] = longint'(s * amp * triangle(tau - spacing / 2.0) * re + sigma * (rho * g0i + w * g1i));
    v[3] = longint'(s * amp * triangle(tau - spacing / 2.0) * im + sigma * (rho * g0q + w * g1q));
    v[4] = longint'(s * amp * triangle(tau) * re + sigma * g0i);
    v[5] = longint'(s * amp * triangle(tau) * im + sigma * g0q);
    v[6] = longint'(s * amp * triangle(tau + spacing / 2.0) * re + sigma * (rho * g0i + w * g2i));
    v[7] = longint'(s * amp * triangle(tau + spacing / 2.0) * im + sigma * (rho * g0q + w * g2q));
    v[8] = 0;
    v[9] = 0;
    v[10] = longint'(sigma * gni);
    v[11] = longint'(sigma * gnq);
    d = '0;
    for (int t = 0; t < 12; t++) d[36*t+:36] = v[t][35:0];
    d[437:432] = ch[5:0];
    d[445:438] = rn;
    d[477:446] = 32'(period);
    d[541:478] = 64'(sample);
    d[573:542] = 32'(sample >> 10);
    d[591:574] = flags;
    d[574+`CPG_DFLAG_LATE_CORR] = flags[`CPG_DFLAG_LATE_CORR] | late_corr;
    d[655:592] = freq_off;
    d[719:656] = rate_off;
    d[751:720] = code_dll[31:0];
    period++;
    return d;
  endfunction

endclass
