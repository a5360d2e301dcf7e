// Scenario of each slot: case file, integer signal generator, codes and assistance words.
// The generator is the one of the reference model, so both make the same band samples.

longint cs[2][string];
longint ex[2][string];
bit case_on[2];
string case_path[2];

bit prim_chip[2][10230];
bit sec_chip[2][2048];
int cos_table[256];

task automatic read_pairs(input string path, ref longint pairs[string]);
  int fd;
  string line;
  string name;
  longint value;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    $error("can't open %s", path);
    $finish;
  end
  while (!$feof(fd)) begin
    line = "";
    void'($fgets(line, fd));
    if (line.len() > 0 && line.substr(0, 0) != "#") begin
      if ($sscanf(line, "%s %d", name, value) == 2) begin
        pairs[name] = value;
      end
    end
  end
  $fclose(fd);
endtask

function automatic longint get(int slot, string name);
  if (!cs[slot].exists(name)) begin
    $error("case of slot %0d has no %s", slot, name);
    return 0;
  end
  return cs[slot][name];
endfunction

function automatic longint unsigned mix(longint unsigned x);
  longint unsigned z;
  z = x + 64'h9E3779B97F4A7C15;
  z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
  z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
  return z ^ (z >> 31);
endfunction

function automatic longint unsigned stream_key(int slot, int stream);
  return (longint'(get(slot, "seed")) << 40) + (longint'(stream) << 56);
endfunction

// GPS C/A chips of one PRN
task automatic make_ca(input int slot, input int prn);
  int tap_a[32] = '{2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9, 1, 2, 3, 4, 5, 6, 1, 4, 5,
                    6, 7, 8, 1, 2, 3, 4};
  int tap_b[32] = '{6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10, 4, 5, 6, 7, 8, 9, 3, 6,
                    7, 8, 9, 10, 6, 7, 8, 9};
  bit [9:0] g1;
  bit [9:0] g2;
  bit fb1;
  bit fb2;
  g1 = '1;
  g2 = '1;
  for (int i = 0; i < 1023; i++) begin
    prim_chip[slot][i] = g1[9] ^ g2[tap_a[prn-1]-1] ^ g2[tap_b[prn-1]-1];
    fb1 = g1[2] ^ g1[9];
    fb2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9];
    g1 = {g1[8:0], fb1};
    g2 = {g2[8:0], fb2};
  end
endtask

task automatic make_codes(input int slot);
  longint unsigned base;
  if (get(slot, "code_kind") == 0) begin
    make_ca(slot, int'(get(slot, "prn")));
  end else begin
    base = stream_key(slot, 1);
    for (int i = 0; i < int'(get(slot, "code_len")); i++) begin
      prim_chip[slot][i] = mix(base + longint'(i)) % 2 != 0;
    end
  end
  base = stream_key(slot, 2);
  for (int i = 0; i < int'(get(slot, "sec_len")); i++) begin
    sec_chip[slot][i] = mix(base + longint'(i)) % 2 != 0;
  end
endtask

function automatic bit data_bit(int slot, longint index);
  return ((mix(stream_key(slot, 3) + index) & 64'd1) != 0) && (get(slot, "data_on") != 0);
endfunction

function automatic logic [127:0] assist_word(int slot, int word);
  logic [127:0] value;
  longint q;
  for (int i = 0; i < 128; i++) begin
    q = longint'(128 * word) + longint'(i);
    value[i] = data_bit(slot, get(slot, "sym_base") + q) ^ (q == get(slot, "assist_flip"));
  end
  return value;
endfunction

function automatic logic [63:0] primary_word(int slot, int word);
  logic [63:0] value;
  value = '0;
  for (int i = 0; i < 64; i++) begin
    if (longint'(64 * word) + longint'(i) < get(slot, "code_len")) begin
      value[i] = prim_chip[slot][64*word+i];
    end
  end
  return value;
endfunction

function automatic logic [63:0] secondary_word(int slot, int word);
  logic [63:0] value;
  value = '0;
  for (int i = 0; i < 64; i++) begin
    if (longint'(64 * word) + longint'(i) < get(slot, "sec_len")) begin
      value[i] = sec_chip[slot][64*word+i];
    end
  end
  return value;
endfunction

// 4-bit band codes of band sample n of the run
task automatic band_code(input int slot, input longint unsigned n, output int code_i,
                         output int code_q);
  longint unsigned triangle;
  longint unsigned phase;
  longint unsigned code;
  longint accel;
  longint bend;
  longint chips;
  longint chip;
  longint period;
  longint length;
  bit value;
  longint amp;
  int k;
  longint sig_i;
  longint sig_q;
  longint unsigned noise;
  longint total;
  longint value_i;
  longint value_q;
  triangle = (n == 0) ? 0 : (n * (n - 1)) >> 1;
  phase = get(slot, "sig_phase0") + n * get(slot, "sig_freq") + triangle * get(slot, "sig_accel");
  // The code acceleration is in 2^-64 chip, so floor(triangle * accel / 2^32)
  // is formed from the 32-bit halves of triangle to stay inside 64 bits.
  accel = get(slot, "sig_code_accel");
  bend = longint'(triangle >> 32) * accel + ((longint'(triangle & 64'hffff_ffff) * accel) >>> 32);
  code = get(slot, "sig_code0") + n * get(slot, "sig_code_rate") + bend;
  chips = longint'(code >> 32);
  length = get(slot, "code_len");
  chip = chips % length;
  period = chips / length;
  value = prim_chip[slot][int'(chip)];
  if (get(slot, "boc") != 0) value ^= code[31];
  if (get(slot, "sec_len") != 0) value ^= sec_chip[slot][int'(period % get(slot, "sec_len"))];
  value ^= data_bit(slot, period / get(slot, "data_period"));
  amp = value ? -get(slot, "sig_amp") : get(slot, "sig_amp");
  k = int'(phase >> 56);
  sig_i = (amp * cos_table[k]) >>> 10;
  sig_q = (amp * cos_table[(k-64)&255]) >>> 10;
  noise = mix(stream_key(slot, 4) + 2 * n);
  total = longint'(noise[15:0]) + longint'(noise[31:16]) + longint'(noise[47:32]) +
      longint'(noise[63:48]);
  value_i = sig_i + (((total - 131070) * get(slot, "noise_scale")) >>> 16);
  noise = mix(stream_key(slot, 4) + 2 * n + 1);
  total = longint'(noise[15:0]) + longint'(noise[31:16]) + longint'(noise[47:32]) +
      longint'(noise[63:48]);
  value_q = sig_q + (((total - 131070) * get(slot, "noise_scale")) >>> 16);
  value_i = value_i >>> get(slot, "q_log2");
  value_q = value_q >>> get(slot, "q_log2");
  code_i = (value_i > 7) ? 7 : ((value_i < -8) ? -8 : int'(value_i));
  code_q = (value_q > 7) ? 7 : ((value_q < -8) ? -8 : int'(value_q));
endtask

// tracking sample t of the run: L1 pair sums, L5 levels
task automatic tracking_sample(input int slot, input longint t, output int value_i,
                               output int value_q);
  int ci;
  int cq;
  int ci2;
  int cq2;
  if (get(slot, "band") == 0) begin
    band_code(slot, 2 * t, ci, cq);
    band_code(slot, 2 * t + 1, ci2, cq2);
    value_i = (2 * ci + 1) + (2 * ci2 + 1);
    value_q = (2 * cq + 1) + (2 * cq2 + 1);
  end else begin
    band_code(slot, t, ci, cq);
    value_i = 2 * ci + 1;
    value_q = 2 * cq + 1;
  end
endtask

initial begin
  for (int k = 0; k < 256; k++) begin
    cos_table[k] = int'($floor(1024.0 * $cos(2.0 * 3.14159265358979323846 * k / 256.0) + 0.5));
  end
end
