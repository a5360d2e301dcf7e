// Bursts of resets on both sides of the sample crossing, included inside tb_top

typedef struct {
  bit     core;
  integer delay;
  integer width;
} reset_pulse_t;

// Each pulse starts delay cycles of its own clock after the previous pulse of
// its domain ends, or after the burst starts, and lasts width cycles
reset_pulse_t burst[$];
realtime fe_assert_last;
realtime fe_release_last;
realtime core_assert_first;
realtime core_assert_last;
realtime core_release_last;

localparam [31:0] IRQ_BREAK_BIT = 32'h1 << `CPG_IRQ_TIME_BREAK;
localparam [31:0] IRQ_LOSS_BIT = 32'h1 << `CPG_IRQ_FE_LOSS;

function automatic reset_pulse_t reset_pulse(input bit core, input integer delay,
                                             input integer width);
  reset_pulse_t item;
  item.core  = core;
  item.delay = delay;
  item.width = width;
  return item;
endfunction

task automatic set_missing(input bit missing);
  u_l1.force_missing = missing;
  u_l5.force_missing = missing;
endtask

// Assert at a random point of the cycle, release right after a clock edge.
// The last core pulse of a burst ends the run of samples sent as missing.
task automatic drive_resets(input bit core);
  integer first;
  integer last;
  first = -1;
  last  = -1;
  foreach (burst[index]) begin
    if (burst[index].core != core) continue;
    if (first < 0) first = index;
    last = index;
  end
  foreach (burst[index]) begin
    if (burst[index].core != core) continue;
    if (core) begin
      wait_core(burst[index].delay);
      #($urandom_range(0, 2777) / 1000.0);
      rst_n = 1'b0;
      if (index == first) core_assert_first = $realtime;
      core_assert_last = $realtime;
      if (index == last) set_missing(1'b0);
      wait_core(burst[index].width);
      rst_n <= 1'b1;
      core_release_last = $realtime;
    end else begin
      wait_fe(burst[index].delay);
      #($urandom_range(0, 24437) / 1000.0);
      fe_rst_n = 1'b0;
      fe_assert_last = $realtime;
      wait_fe(burst[index].width);
      fe_rst_n <= 1'b1;
      fe_release_last = $realtime;
    end
  end
endtask

task automatic choose_burst(input integer number);
  integer pulses;
  bit     core;
  burst.delete();
  case (number)
    0: begin
      burst.push_back(reset_pulse(1'b0, 0, 1));
      burst.push_back(reset_pulse(1'b0, 3, 1));
    end
    1:  repeat (6) burst.push_back(reset_pulse(1'b0, $urandom_range(0, 8), 1));
    2: begin
      burst.push_back(reset_pulse(1'b0, 0, 20));
      burst.push_back(reset_pulse(1'b0, 5, 1));
    end
    3: begin
      burst.push_back(reset_pulse(1'b1, 0, 1));
      burst.push_back(reset_pulse(1'b1, 12, 1));
      burst.push_back(reset_pulse(1'b1, 30, 4));
    end
    4: begin
      burst.push_back(reset_pulse(1'b1, 0, 100));
      burst.push_back(reset_pulse(1'b1, 20, 1));
    end
    5: begin
      burst.push_back(reset_pulse(1'b0, 0, 1));
      burst.push_back(reset_pulse(1'b1, 30, 1));
    end
    6: begin
      burst.push_back(reset_pulse(1'b1, 0, 1));
      burst.push_back(reset_pulse(1'b0, 2, 1));
    end
    7: begin
      burst.push_back(reset_pulse(1'b0, 0, 30));
      burst.push_back(reset_pulse(1'b1, 50, 20));
    end
    8: begin
      burst.push_back(reset_pulse(1'b1, 0, 200));
      burst.push_back(reset_pulse(1'b0, 5, 1));
    end
    9: begin
      burst.push_back(reset_pulse(1'b0, 0, 4));
      burst.push_back(reset_pulse(1'b1, 0, 4));
    end
    10: begin
      burst.push_back(reset_pulse(1'b1, 0, 3));
      burst.push_back(reset_pulse(1'b0, 1, 2));
      burst.push_back(reset_pulse(1'b1, 40, 1));
      burst.push_back(reset_pulse(1'b0, 6, 1));
    end
    11: repeat (6) burst.push_back(reset_pulse(1'b0, $urandom_range(0, 8), 1));
    12: begin
      burst.push_back(reset_pulse(1'b0, 0, 1));
      burst.push_back(reset_pulse(1'b0, 1, 1));
      burst.push_back(reset_pulse(1'b0, 0, 2));
    end
    13: begin
      burst.push_back(reset_pulse(1'b0, 0, 3));
      burst.push_back(reset_pulse(1'b1, 2, 1));
    end
    default: begin
      pulses = $urandom_range(2, 6);
      // odd rounds reset the fe side only
      repeat (pulses) begin
        core = number % 2 != 0 ? 1'b0 : 1'($urandom_range(0, 1));
        if (core)
          burst.push_back(
              reset_pulse(
              1'b1, $urandom_range(0, 60), $urandom_range(0, 1) != 0 ? 1 : $urandom_range(1, 100)));
        else
          burst.push_back(
              reset_pulse(
              1'b0, $urandom_range(0, 8), $urandom_range(0, 1) != 0 ? 1 : $urandom_range(1, 12)));
      end
    end
  endcase
endtask

// Count of the sample captured when event_in rose, as the fe side tags it
task automatic tagged_count(output longint truth, output longint tag);
  logic [31:0] status, lo, hi;
  fork
    send_event(3, 30, 1'b1);
    begin
      wait (event_in === 1'b1);
      truth = u_l1.count;
    end
  join
  wait_count(u_l1.count + 300);
  u_axil.read(REG_EVENT_STATUS, status);
  if (status[3:0] != 1) fail($sformatf("EVENT_STATUS %h after one event", status));
  u_axil.read(REG_EVENT_COUNT_LO, lo);
  u_axil.read(REG_EVENT_COUNT_HI, hi);
  u_axil.write(REG_EVENT_POP, 32'h1);
  tag = {hi, lo};
endtask

// Register accesses queued and then made from one place, because Verilator
// copies a task's body into every call
typedef struct packed {
  logic [7:0]  kind;
  logic [15:0] addr;
  logic [31:0] data;
  logic [31:0] mask;
} access_t;

access_t accesses[$];
logic [31:0] access_data[$];

function automatic void queue_access(input logic [7:0] kind, input logic [15:0] addr,
                                     input logic [31:0] data = 32'h0,
                                     input logic [31:0] mask = 32'hFFFF_FFFF);
  access_t item;
  item.kind = kind;
  item.addr = addr;
  item.data = data;
  item.mask = mask;
  accesses.push_back(item);
endfunction

// W writes, R reads into access_data, C reads and compares
task automatic run_accesses;
  logic [31:0] value;
  access_data.delete();
  foreach (accesses[index]) begin
    case (accesses[index].kind)
      "W": u_axil.write(accesses[index].addr, accesses[index].data);
      "R": begin
        u_axil.read(accesses[index].addr, value);
        access_data.push_back(value);
      end
      default: u_axil.read_check(accesses[index].addr, accesses[index].data, accesses[index].mask);
    endcase
  end
  accesses.delete();
endtask

task automatic burst_round(input integer number);
  logic   [31:0] scratch;
  logic   [31:0] gap_before;
  logic   [31:0] missing_before [2];
  logic   [31:0] dropped_before;
  logic   [31:0] dropped;
  logic   [31:0] irq_status;
  logic   [31:0] time_status;
  longint        at;
  longint        count;
  longint        truth;
  longint        tag;
  longint        shift;
  bit            has_fe;
  bit            has_core;
  bit            shift_allowed;
  bit            slow;
  real           slow_factor;
  integer        break_expected;
  string         pattern;

  // time valid, and a step left pending
  for (integer command = 1; command <= 2; command++) begin
    time_change(command, u_l1.count + (command == 1 ? 4600 : 40000),
                command == 1 ? longint'(number) + 100 : 0, command == 1 ? 0 : 1000, 32'h0, 0);
    if (command == 1) begin
      run_to(u_l1.count + 4700);
      wait_change_done();
    end
  end

  // Rounds 11 to 13, and some later rounds of fe resets alone, run the core
  // clock below fe_clk during the burst, so the read side of the crossing
  // answers the fe side's resets slowly
  choose_burst(number);
  slow        = number >= 11 && number <= 13;
  slow_factor = number == 12 ? 4.0 : 1.24;
  has_fe      = 1'b0;
  has_core    = 1'b0;
  pattern     = "";
  foreach (burst[index]) begin
    if (burst[index].core) has_core = 1'b1;
    else has_fe = 1'b1;
  end
  if (number > 13 && !has_core) begin
    slow        = 1'($urandom_range(0, 1));
    slow_factor = $urandom_range(0, 1) != 0 ? 1.24 : 1.0 + $urandom_range(1, 40) / 10.0;
  end
  foreach (burst[index]) begin
    pattern = {
      pattern,
      slow && index == 0 ? $sformatf(" clk at fe_clk/%0.2f", slow_factor) : "",
      $sformatf(
          " %s(+%0d,%0d)",
          burst[index].core ? "rst_n" : "fe_rst_n",
          burst[index].delay,
          burst[index].width
      )
    };
  end

  // state before the burst
  wait_mid_window();
  scratch = $urandom;
  queue_access("W", REG_SCRATCH, scratch);
  queue_access("W", REG_TIME_STATUS, 32'h39);
  queue_access("W", REG_IRQ_STATUS, 32'hFFFF_FFFF);
  queue_access("C", REG_TIME_STATUS, 32'h6, 32'h3F);
  queue_access("R", REG_FE_GAP);
  queue_access("R", REG_FE_MISSING_L1);
  queue_access("R", REG_FE_MISSING_L5);
  queue_access("R", REG_FE_DROPPED);
  run_accesses();
  gap_before = access_data[0];
  missing_before = '{access_data[1], access_data[2]};
  dropped_before = access_data[3];

  // The burst. With a core reset in it, every sample driven before the last
  // one goes out as missing, so a stale entry shows in FE_MISSING.
  at = u_l1.count;
  $display("%t burst %0d at count %0d:%s", $realtime, number, at, pattern);
  if (has_core) set_missing(1'b1);
  if (slow) clk_half_ns = slow_factor * FE_CLK_HALF_NS;
  fork
    drive_resets(1'b0);
    drive_resets(1'b1);
  join
  // back to full speed before the slow side lets the FIFO overflow
  if (slow) begin
    wait_fe(8);
    clk_half_ns = CLK_HALF_NS;
  end
  wait_fe(100);
  if (has_core) begin
    queue_access("C", REG_FE_CTRL, 32'h0);
    queue_access("W", REG_FE_CTRL, 32'h1);
    run_accesses();
    for (integer band = 0; band < 2; band++) bank_logged[band] = 1'b0;
  end
  wait_fe(100);

  // Capture may start late when a core reset cleared CAPTURE_EN before the
  // last fe reset ended, because it waits for our write. The event tag tells
  // by how many edges.
  shift_allowed = has_core && has_fe &&
      core_assert_first < fe_release_last + 2.0 * FE_CLK_HALF_NS * (u_l1.first_edge + 4);
  tagged_count(truth, tag);
  shift = truth - tag;
  if (shift != 0) begin
    $display("%t burst %0d: capture started %0d edges late", $realtime, number, shift);
    if (!shift_allowed || shift < 0)
      fail($sformatf("burst %0d: event at count %0d tagged %0d", number, truth, tag));
    u_l1.count = u_l1.count - shift;
    u_l5.count = u_l5.count - shift;
  end

  // The crossing runs again, and no stale or missing sample reached the
  // core. A core reset clears the registers, fe resets keep them.
  queue_access("C", REG_FE_STATUS, 32'h5, 32'h7);
  queue_access("C", REG_FE_GAP, has_core ? 32'h0 : gap_before);
  queue_access("C", REG_FE_MISSING_L1, has_core ? 32'h0 : missing_before[0]);
  queue_access("C", REG_FE_MISSING_L5, has_core ? 32'h0 : missing_before[1]);
  queue_access("C", REG_SCRATCH, has_core ? 32'h0 : scratch);
  if (has_core) begin
    queue_access("C", REG_IRQ_ENABLE, 32'h0);
    queue_access("C", REG_PPS_WIDTH, 32'd4092000);
    queue_access("C", REG_FE_STATS_CTRL, 32'h0000_0C00);
    queue_access("C", REG_FE_STATS_HELD, 32'h0);
    queue_access("C", REG_FE_STATS_LOST_L1, 32'h0);
    queue_access("C", REG_FE_STATS_LOST_L5, 32'h0);
  end
  queue_access("R", REG_IRQ_STATUS);
  queue_access("R", REG_FE_DROPPED);
  queue_access("R", REG_TIME_STATUS);
  queue_access("R", REG_FE_COUNT_LO);
  queue_access("R", REG_FE_COUNT_HI);
  run_accesses();
  irq_status = access_data[0];
  dropped = access_data[1];
  time_status = access_data[2];
  count = {access_data[4], access_data[3]};
  if (count > u_l1.count || count < u_l1.count - 64)
    fail($sformatf("burst %0d: FE_COUNT %0d, band port at %0d", number, count, u_l1.count));
  if ((irq_status & IRQ_LOSS_BIT) != 0)
    fail($sformatf("burst %0d: FE_LOSS raised, IRQ_STATUS %h", number, irq_status));

  // Entries dropped: after an fe reset only those of the crossing's hold,
  // after a core reset alone those the fe side sent meanwhile
  if (has_fe && !has_core && dropped > 64)
    fail($sformatf("burst %0d: FE_DROPPED %0d after fe resets", number, dropped));
  if (has_core && !has_fe && dropped == dropped_before)
    fail($sformatf("burst %0d: FE_DROPPED still %0d after a core reset", number, dropped));

  // Time: invalid, the step dropped, and a break where the core saw a restart
  // with a count known. An fe reset that starts after a core reset may come
  // before or after the core's first entry, so that case is open.
  if (!has_core) break_expected = 1;
  else if (!has_fe || fe_assert_last < core_assert_last) break_expected = 0;
  else break_expected = -1;
  if (time_status[2:1] != 0)
    fail($sformatf("burst %0d: TIME_STATUS %h, time valid or a change pending", number, time_status
         ));
  if (break_expected >= 0 && time_status[0] != break_expected[0])
    fail($sformatf("burst %0d: BREAK %0d, expected %0d", number, time_status[0], break_expected));
  if (time_status[0] != |(irq_status & IRQ_BREAK_BIT))
    fail($sformatf(
         "burst %0d: BREAK %0d and TIME_BREAK interrupt %0d",
         number,
         time_status[0],
         |(irq_status & IRQ_BREAK_BIT)
         ));
  if (break_expected < 0)
    $display("%t burst %0d: BREAK %0d where either is allowed", $realtime, number, time_status[0]);

  if (has_core) log_stats("core_reset");
  else log_stats($sformatf("fereset %0d %0d", at, dropped));
  if (has_fe) log_stats($sformatf("shift %0d", shift));

  // statistics again, from the band files
  if (has_core) begin
    queue_access("W", REG_IRQ_STATUS, 32'hFFFF_FFFF);
    queue_access("W", REG_IRQ_ENABLE, IRQ_STATS_BIT);
    run_accesses();
    wait_mid_window();
    stats_control(12, 1'b1);
  end
  windows(2);
endtask

task automatic test_fe_reset_burst;
  integer rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
  run_model($sformatf(
            "stats-band --build %s --out . --counts 200000 --seed %0d --no-gaps",
            L5_EN ? "l1l5" : "l1",
            5 + L5_EN
            ));
  u_l1.open_file("band_l1.hex");
  if (L5_EN) u_l5.open_file("band_l5.hex");
  if (total_errors() != 0) finish();
  power_on();
  open_stats_log();

  u_axil.write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  u_axil.write(REG_IRQ_ENABLE, IRQ_STATS_BIT);
  wait_mid_window();
  stats_control(12, 1'b1);
  stats_on = 1'b1;
  windows(2);

  for (integer number = 0; number < rounds; number++) burst_round(number);

  close_stats_log();
  finish();
endtask
