// Fixed-point model of the tracking loops, for the unit testbench

class loop_model;

  localparam int NCH = 64;

  int num_ch;

  // global settings
  int cn0_avg = 5;
  int amp_avg = 5;
  int lock_avg = 3;
  int pl_ratio = 24;
  int lock_in = 8;
  int lock_out = 16;
  int fl_thresh = 838861;
  int cl_thresh = 6400;
  int bs_thresh = 16;
  int mm_window = 128;
  int mm_thresh = 44;

  // per-channel settings
  int int_len[NCH];
  int sym_len[NCH];
  bit assist_en[NCH];
  bit [31:0] assist_start[NCH];
  int cn0_offset[NCH];
  longint coef[NCH][7];
  int shift[NCH][7];

  // channel
  bit active[NCH];
  bit [7:0] run[NCH];
  int mode[NCH];
  bit fallback[NCH];
  bit mismatch_sticky[NCH];
  bit underrun_sticky[NCH];

  // aiding words: in force, and one pending with its block
  bit [3:0] aid_force[NCH];
  bit [3:0] aid_pend[NCH];
  bit [31:0] aid_pend_block[NCH];
  bit aid_pend_valid[NCH];
  bit in_underrun[NCH];

  // assistance words the ring holds, by stream index
  bit [127:0] words[NCH][int];
  int words_limit[NCH];

  // intake state
  longint acc[NCH][8];
  int count[NCH];
  bit acc_wiped[NCH];
  bit acc_underrun[NCH];
  bit sign[NCH];
  bit sign_valid[NCH];
  bit [31:0] sign_period[NCH];
  int hist[NCH][20];
  bit bit_sync[NCH];
  int bit_edge[NCH];

  // integration state
  bit prev_valid[NCH];
  int prev_theta[NCH];
  bit prev_wiped[NCH];
  bit [31:0] prev_end[NCH];
  longint term_p[NCH];
  longint term_d[NCH];
  bit stats[NCH];
  bit [63:0] avg_p[NCH];
  bit [63:0] avg_n[NCH];
  longint avg_i[NCH];
  longint avg_q[NCH];
  longint avg_s[NCH];
  bit lock[NCH][3];
  int lock_count[NCH][3];
  bit ever_code[NCH];
  int window[NCH];
  int jumps[NCH];
  bit [7:0] seq[NCH];

  // results: the last correction written, and the table's entry of each parity
  // of the due block
  bit [191:0] corr[NCH];
  bit [191:0] entry[NCH][2];
  bit [31:0] lstat_queue[$];
  int lstat_channel_queue[$];
  bit [31:0] last_lstat[NCH];
  bit lstat_seen[NCH];
  longint counters[9];
  int irq_underrun;
  int irq_mismatch;

  // discriminator records, LOST left at 0
  bit [1023:0] rec_queue[$];
  longint records_formed;


  function new(int channels);
    num_ch = channels;
    for (int c = 0; c < NCH; c++) begin
      int_len[c] = 1;
      sym_len[c] = 20;
      assist_en[c] = 0;
      assist_start[c] = 0;
      words_limit[c] = 1 << 30;
      corr[c] = '0;
      entry[c][0] = '0;
      entry[c][1] = '0;
      aid_force[c] = 0;
      aid_pend[c] = 0;
      aid_pend_block[c] = 0;
      aid_pend_valid[c] = 0;
      clear_state(c);
    end
    foreach (counters[i]) counters[i] = 0;
  endfunction

  function void clear_state(int c);
    for (int k = 0; k < 8; k++) acc[c][k] = 0;
    count[c] = 0;
    acc_wiped[c] = 0;
    acc_underrun[c] = 0;
    sign[c] = 0;
    sign_valid[c] = 0;
    sign_period[c] = 0;
    for (int k = 0; k < 20; k++) hist[c][k] = 0;
    bit_sync[c] = 0;
    bit_edge[c] = 0;
    prev_valid[c] = 0;
    prev_theta[c] = 0;
    prev_wiped[c] = 0;
    prev_end[c] = 0;
    term_p[c] = 0;
    term_d[c] = 0;
    stats[c] = 0;
    avg_p[c] = 0;
    avg_n[c] = 0;
    avg_i[c] = 0;
    avg_q[c] = 0;
    avg_s[c] = 0;
    for (int k = 0; k < 3; k++) begin
      lock[c][k] = 0;
      lock_count[c][k] = 0;
    end
    ever_code[c] = 0;
    window[c] = 0;
    jumps[c] = 0;
    seq[c] = 0;
    fallback[c] = 0;
    mismatch_sticky[c] = 0;
    underrun_sticky[c] = 0;
    in_underrun[c] = 0;
    lstat_seen[c] = 0;
    last_lstat[c] = 0;
  endfunction

  // Commands
  function void command(int c, bit [7:0] cmd_run, int kind, int cmd_mode, bit [3:0] aiding = 0);
    if (c >= num_ch) return;
    if (kind == 1) begin
      clear_state(c);
      corr[c] = '0;
      entry[c][0] = '0;
      entry[c][1] = '0;
      active[c] = 1;
      run[c] = cmd_run;
      mode[c] = cmd_mode;
      aid_force[c] = aiding;
      aid_pend_valid[c] = 0;
    end else if (kind == 2) begin
      active[c] = 0;
      aid_force[c] = 0;
      aid_pend_valid[c] = 0;
    end else if (active[c]) begin
      mode[c] = cmd_mode;
    end
  endfunction

  function void time_break();
    for (int c = 0; c < num_ch; c++) begin
      active[c] = 0;
      aid_force[c] = 0;
      aid_pend_valid[c] = 0;
    end
  endfunction

  // An accepted AIDING command
  function void aid(int c, bit [3:0] word, bit [31:0] block);
    if (c >= num_ch) return;
    aid_pend[c] = word;
    aid_pend_block[c] = block;
    aid_pend_valid[c] = 1;
  endfunction

  // The word an integration with last block k uses
  function bit [3:0] use_word(int c, bit [31:0] k);
    bit [31:0] distance;
    distance = k - aid_pend_block[c];
    if (aid_pend_valid[c] && !distance[31]) begin
      aid_force[c] = aid_pend[c];
      aid_pend_valid[c] = 0;
    end
    return aid_force[c];
  endfunction

  function bit [8:0] aiding_status(int c);
    if (c >= num_ch) return 0;
    return {aid_pend_valid[c], aid_pend_valid[c] ? aid_pend[c] : 4'd0, aid_force[c]};
  endfunction

  function void assist_restart(int c);
    underrun_sticky[c] = 0;
    in_underrun[c] = 0;
    fallback[c] = 0;
    mismatch_sticky[c] = 0;
  endfunction

  static function int clamp_len(int v);
    if (v == 0) return 1;
    if (v > 20) return 20;
    return v;
  endfunction

  static function longint sext(longint v, int bits);
    longint m;
    m = longint'(1) << (bits - 1);
    v = v & ((longint'(1) << bits) - 1);
    return (v ^ m) - m;
  endfunction

  // Dump intake; returns 1 when an integration was processed
  function bit dump(bit [751:0] d);
    int c;
    bit [7:0] dump_run;
    bit [31:0] p;
    bit [31:0] k;
    bit [17:0] flags;
    longint taps[12];
    bit assisted;
    bit [31:0] since;
    bit [6:0] symbol_bit;
    longint dref;
    longint q;
    int M;
    int Ps;
    int r;
    bit wiped;
    bit underrun;
    bit negative;
    longint vals[8];
    bit closing;
    bit complete;
    c = int'(d[437:432]);
    dump_run = d[445:438];
    p = d[477:446];
    k = d[573:542];
    flags = d[591:574];
    for (int t = 0; t < 12; t++) taps[t] = sext(longint'(d[36*t+:36]), 36);
    counters[0]++;
    if (c >= num_ch || !active[c] || dump_run != run[c]) begin
      counters[2]++;
      return 0;
    end
    if (flags[1]) begin
      counters[3]++;
      return 0;
    end
    if (flags[0] || flags[2]) begin
      counters[1]++;
      return 0;
    end

    // timing
    M = clamp_len(int_len[c]);
    Ps = clamp_len(sym_len[c]);
    assisted = assist_en[c] && (p >= assist_start[c]);
    if (assisted) begin
      since = p - assist_start[c];
      dref = longint'(since);
      q = dref / longint'(Ps);
    end else if (bit_sync[c]) begin
      dref = longint'(p) + 20 - longint'(bit_edge[c]);
    end else begin
      dref = longint'(p);
    end
    r = int'(dref % longint'(M));

    // wipe
    wiped = 0;
    underrun = 0;
    negative = 0;
    if (assisted) begin
      longint w;
      w = q >> 7;
      if (words[c].exists(int'(w)) && w < longint'(words_limit[c])) begin
        if (!fallback[c]) begin
          wiped = 1;
          symbol_bit = q[6:0];
          negative = words[c][int'(w)][symbol_bit];
        end
      end else if (!fallback[c]) begin
        underrun = 1;
      end
    end
    for (int t = 0; t < 6; t++) vals[t] = negative ? -taps[t+2] : taps[t+2];
    vals[6] = taps[10];
    vals[7] = taps[11];

    // integration
    if (r == 0) begin
      for (int t = 0; t < 8; t++) acc[c][t] = vals[t];
      count[c] = 1;
      acc_wiped[c] = wiped;
      acc_underrun[c] = underrun;
    end else begin
      for (int t = 0; t < 8; t++) acc[c][t] = sext(acc[c][t] + vals[t], 41);
      count[c] = (count[c] + 1) % 32;
      acc_wiped[c] = acc_wiped[c] && wiped;
      acc_underrun[c] = acc_underrun[c] || underrun;
    end
    closing  = (r == M - 1);
    complete = closing && (count[c] == M);
    if (closing) count[c] = 0;

    // bit sync
    if (!bit_sync[c]) begin
      bit s;
      s = taps[4] < 0;
      if (sign_valid[c] && sign_period[c] == p - 1 && sign[c] != s) begin
        int j;
        int thr;
        bit low;
        j = p % 20;
        hist[c][j] = (hist[c][j] + 1) % 256;
        thr = bs_thresh == 0 ? 1 : bs_thresh;
        if (hist[c][j] >= thr) begin
          low = 1;
          for (int b = 0; b < 20; b++) if (b != j && hist[c][b] > (thr >> 1)) low = 0;
          if (low) begin
            bit_sync[c] = 1;
            bit_edge[c] = j;
          end else begin
            for (int b = 0; b < 20; b++) hist[c][b] = 0;
          end
        end
      end
      sign[c] = s;
      sign_valid[c] = 1;
      sign_period[c] = p;
    end

    // events
    if (underrun) begin
      counters[6]++;
      underrun_sticky[c] = 1;
      if (!in_underrun[c]) irq_underrun++;
      in_underrun[c] = 1;
    end
    if (wiped) in_underrun[c] = 0;

    if (closing && !complete) counters[5]++;
    if (complete) begin
      integrate(c, M, p, k + 32'd2, k, d[580] ? d[541:478] : {d[540:478], 1'b0}, d[751:592]);
      return 1;
    end
    return 0;
  endfunction

  // Block scaling to the 2^20 range
  static function void scale(input longint v[], output longint o[]);
    longint m;
    int e;
    m = 0;
    foreach (v[i]) m |= (v[i] < 0 ? -v[i] : v[i]);
    e = -1;
    for (int b = 0; b < 63; b++) if (m[b]) e = b;
    o = new[v.size()];
    foreach (v[i]) begin
      if (e > 20) o[i] = v[i] >>> (e - 20);
      else o[i] = v[i] << (20 - e);
    end
  endfunction

  static function int arctan(int i);
    // verilog_format: off
    int table_a[16] = '{2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
                        5215, 2608, 1304, 652, 326, 163, 81};
    // verilog_format: on
    return table_a[i];
  endfunction

  static function void cordic(longint x0, longint y0, output longint xo, output int zo);
    longint x;
    longint y;
    longint xn;
    longint yn;
    longint z;
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = 1 << 23;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + longint'(arctan(i));
      end else begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - longint'(arctan(i));
      end
      x = sext(xn, 24);
      y = sext(yn, 24);
    end
    xo = x;
    zo = int'(sext(z, 24));
  endfunction

  static function longint divide(longint y, longint u, int first, int last);
    longint qv;
    qv = 0;
    for (int i = first; i <= last; i++) begin
      if (y >= 0) begin
        y  = y - (u >>> i);
        qv = qv + (longint'(1) << (last - i));
      end else begin
        y  = y + (u >>> i);
        qv = qv - (longint'(1) << (last - i));
      end
    end
    return qv;
  endfunction

  static function int fold(longint v);
    return int'(((v + (1 << 22)) & ((1 << 23) - 1)) - (1 << 22));
  endfunction

  static function int lg(bit [63:0] x);
    // verilog_format: off
    int lt[64] = '{  0,  17,  34,  51,  67,  84, 100, 115, 131, 146, 161, 176, 191, 206, 220, 234,
                   248, 262, 276, 289, 302, 315, 328, 341, 354, 367, 379, 391, 403, 415, 427, 439,
                   451, 462, 474, 485, 496, 507, 518, 529, 540, 550, 561, 571, 582, 592, 602, 612,
                   622, 632, 642, 652, 661, 671, 680, 690, 699, 708, 717, 726, 735, 744, 753, 762};
    // verilog_format: on
    int e;
    bit [63:0] a;
    e = 0;
    for (int b = 0; b < 64; b++) if (x[b]) e = b;
    a = x << (63 - e);
    return ((e * 197283) >> 8) + lt[a[62:57]];
  endfunction

  static function longint term(longint kv, int s, longint v);
    longint prod;
    prod = kv * v;
    if (s == 0) return prod;
    return (prod + (longint'(1) << (s - 1))) >>> s;
  endfunction

  // Integration stage
  function void integrate(int c, int M, bit [31:0] pe, bit [31:0] due, bit [31:0] k,
                          bit [63:0] epoch_count, bit [159:0] offset);
    longint sp[];
    longint sel[];
    longint ss[];
    longint unused_x;
    int unused_z;
    longint xe;
    longint xl;
    int theta;
    int phi;
    int fe;
    bit fe_valid;
    longint dcode;
    bit linear;
    longint u;
    bit pll;
    bit fll;
    longint pk;
    longint fk;
    longint dk;
    longint tp;
    longint td;
    longint dF;
    longint dR;
    longint dG;
    longint pi12;
    longint pq12;
    longint ni12;
    longint nq12;
    bit [63:0] pp;
    bit [63:0] np;
    longint amp_in;
    int cn0;
    bit pass[3];
    bit lost;
    bit fire;
    bit [31:0] ls;
    bit wiped;
    bit [3:0] word;
    bit [1:0] carrier;
    bit gate_pll;
    bit gate_fll;
    bit gate_dll;
    bit aided;
    bit [1023:0] r;

    counters[4]++;
    wiped = acc_wiped[c];

    // discriminators
    scale('{acc[c][2], acc[c][3]}, sp);
    cordic(sp[0], sp[1], unused_x, theta);
    linear = wiped && lock[c][0] && avg_s[c] > 0;
    if (linear) begin
      scale('{acc[c][3], avg_s[c]}, ss);
      u   = (ss[1] * 205887) >> 15;
      phi = int'(divide(ss[0], u, 2, 24));
    end else begin
      phi = wiped ? theta : fold(longint'(theta));
    end
    fe_valid = prev_valid[c] && (pe - prev_end[c] == M);
    if (!fe_valid) fe = 0;
    else if (wiped && prev_wiped[c]) fe = int'(sext(longint'(theta) - longint'(prev_theta[c]), 24));
    else fe = fold(longint'(theta) - longint'(prev_theta[c]));
    scale('{acc[c][0], acc[c][1], acc[c][4], acc[c][5]}, sel);
    cordic(sel[0], sel[1], xe, unused_z);
    cordic(sel[2], sel[3], xl, unused_z);
    if (xe + xl == 0) dcode = 0;
    else dcode = divide(xe - xl, xe + xl, 1, 16);

    // filters
    pll = (mode[c] == 2) || (mode[c] == 3);
    fll = (mode[c] == 1) || (mode[c] == 2);
    word = use_word(c, k);
    carrier = word[2:1];
    gate_pll = (carrier == 1) || (carrier == 0 && pll);
    gate_fll = (carrier == 0) && fll;
    gate_dll = (mode[c] != 0) && !word[0];
    aided = word[0] || (carrier != 0);
    pk = gate_pll ? longint'(phi) : 0;
    fk = gate_fll ? longint'(fe) : 0;
    dk = gate_dll ? dcode : 0;
    tp = term(coef[c][0], shift[c][0], pk);
    td = sext(term(coef[c][5], shift[c][5], dk), 32);
    dF = tp - term_p[c] + term(coef[c][1], shift[c][1], pk) + term(coef[c][3], shift[c][3], fk);
    dR = term(coef[c][2], shift[c][2], pk) + term(coef[c][4], shift[c][4], fk);
    dG = td - term_d[c] + term(coef[c][6], shift[c][6], dk);
    term_p[c] = tp;
    term_d[c] = td;
    if (mode[c] != 0) begin
      seq[c]  = seq[c] + 1;
      corr[c] = {dG[31:0], dR[47:0], dF[63:0], due, run[c], seq[c]};
      entry[c][due[0]] = corr[c];
    end

    // wipe-mismatch detector
    fire = 0;
    if (mode[c] != 0 && fe_valid && wiped && prev_wiped[c]) begin
      int mag;
      window[c]++;
      mag = fe < 0 ? -fe : fe;
      if (mag >= (1 << 22)) jumps[c]++;
      if (jumps[c] > mm_thresh) begin
        fire = 1;
        window[c] = 0;
        jumps[c] = 0;
      end else if (window[c] >= (mm_window == 0 ? 1 : mm_window)) begin
        window[c] = 0;
        jumps[c]  = 0;
      end
    end
    prev_valid[c] = 1;
    prev_theta[c] = theta;
    prev_wiped[c] = wiped;
    prev_end[c] = pe;

    // averages
    pi12 = acc[c][2] >>> 12;
    pq12 = acc[c][3] >>> 12;
    ni12 = acc[c][6] >>> 12;
    nq12 = acc[c][7] >>> 12;
    pp = pi12 * pi12 + pq12 * pq12;
    np = ni12 * ni12 + nq12 * nq12;
    amp_in = (wiped || acc[c][2] >= 0) ? acc[c][2] : -acc[c][2];
    if (!stats[c]) begin
      avg_p[c] = pp;
      avg_n[c] = np;
      avg_i[c] = pi12 < 0 ? -pi12 : pi12;
      avg_q[c] = pq12 < 0 ? -pq12 : pq12;
      avg_s[c] = amp_in;
      stats[c] = 1;
    end else begin
      avg_p[c] = avg_p[c] + 64'(($signed({1'b0, pp}) - $signed({1'b0, avg_p[c]})) >>> cn0_avg);
      avg_n[c] = avg_n[c] + 64'(($signed({1'b0, np}) - $signed({1'b0, avg_n[c]})) >>> cn0_avg);
      avg_i[c] = avg_i[c] + (((pi12 < 0 ? -pi12 : pi12) - avg_i[c]) >>> lock_avg);
      avg_q[c] = avg_q[c] + (((pq12 < 0 ? -pq12 : pq12) - avg_q[c]) >>> lock_avg);
      avg_s[c] = avg_s[c] + ((amp_in - avg_s[c]) >>> amp_avg);
    end

    // C/N0
    if (avg_p[c] > avg_n[c] && avg_n[c] != 0) begin
      cn0 = lg(avg_p[c] - avg_n[c]) - lg(avg_n[c]) - lg(64'(M)) +
          int'(sext(longint'(cn0_offset[c]), 16));
      if (cn0 < 0) cn0 = 0;
      if (cn0 > 65535) cn0 = 65535;
    end else begin
      cn0 = 0;
    end

    // lock detectors
    pass[0] = 16 * avg_i[c] > pl_ratio * avg_q[c];
    pass[1] = fe_valid && ((fe < 0 ? -fe : fe) <= fl_thresh);
    pass[2] = cn0 >= cl_thresh;
    for (int d = 0; d < 3; d++) begin
      int lim_in;
      int lim_out;
      lim_in  = lock_in == 0 ? 1 : lock_in;
      lim_out = lock_out == 0 ? 1 : lock_out;
      if (!lock[c][d]) begin
        lock_count[c][d] = pass[d] ? (lock_count[c][d] + 1) % 256 : 0;
        if (lock_count[c][d] >= lim_in) begin
          lock[c][d] = 1;
          lock_count[c][d] = 0;
        end
      end else begin
        lock_count[c][d] = !pass[d] ? (lock_count[c][d] + 1) % 256 : 0;
        if (lock_count[c][d] >= lim_out) begin
          lock[c][d] = 0;
          lock_count[c][d] = 0;
        end
      end
    end
    if (lock[c][2]) ever_code[c] = 1;
    lost = ever_code[c] && !lock[c][2];
    if (fire) begin
      if (!aided) fallback[c] = 1;
      mismatch_sticky[c] = 1;
      counters[7]++;
      irq_mismatch++;
    end
    ls = {
      7'd0,
      aided,
      !wiped,
      acc_underrun[c],
      fallback[c],
      lost,
      bit_sync[c],
      lock[c][2],
      lock[c][1],
      lock[c][0],
      cn0[15:0]
    };
    lstat_queue.push_back(ls);
    lstat_channel_queue.push_back(c);
    last_lstat[c] = ls;
    lstat_seen[c] = 1;

    // record
    if (word[3]) begin
      r = '0;
      r[5:0] = 6'(c);
      r[15:8] = run[c];
      r[23:16] = seq[c];
      r[27:24] = word;
      r[28] = gate_pll;
      r[29] = gate_fll;
      r[30] = gate_dll;
      r[31] = fe_valid;
      r[36:32] = 5'(M);
      r[38:37] = 2'(mode[c]);
      r[39] = wiped;
      r[95:64] = ls;
      r[127:96] = k;
      r[191:128] = epoch_count;
      r[223:192] = pe;
      r[255:224] = 32'(longint'(phi));
      r[287:256] = 32'(longint'(fe));
      r[319:288] = 32'(dcode);
      r[383:320] = 64'(acc[c][2]);
      r[447:384] = 64'(acc[c][3]);
      r[511:448] = avg_n[c];
      r[575:512] = dF;
      r[639:576] = 64'(sext(dR, 48));
      r[671:640] = dG[31:0];
      r[703:672] = offset[159:128];
      r[767:704] = offset[63:0];
      r[831:768] = offset[127:64];
      rec_queue.push_back(r);
      records_formed++;
    end
  endfunction

endclass
