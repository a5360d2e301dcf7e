// One receiver-time integrator.
//
// The integrator holds a count and T at that count, and each advance moves it
// one sample on by adding the current increment, with the sub-second part
// wrapped into whole seconds. Increments are kept as three precomputed values
// (x, x - 1 s and 1 s - x) so that the wrap decision and both sums run side by
// side. A scheduled change (a time set or a steering step) takes effect on the
// advance into its count, which the due flag marks one advance early.
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_integ (
    input clk,
    input rst_n,

    input                    init,
    input [`CPG_COUNT_W-1:0] init_count,
    input                    advance,

    // pending change, shared by every integrator
    input                       change_valid,
    input                       change_is_set,
    input [   `CPG_COUNT_W-1:0] change_before,
    input [   `CPG_COUNT_W-1:0] change_before2,
    input [`CPG_TIME_SEC_W-1:0] change_sec,
    input [`CPG_TIME_SUB_W-1:0] change_sub,
    input [`CPG_TIME_SUB_W-1:0] change_sub_less,
    input [`CPG_TIME_SUB_W-1:0] change_sub_room,
    input [`CPG_TIME_SUB_W-1:0] change_rate,
    input [`CPG_TIME_SUB_W-1:0] change_rate_less,
    input [`CPG_TIME_SUB_W-1:0] change_rate_room,

    output [   `CPG_COUNT_W-1:0] count,
    output                       time_valid,
    output [`CPG_TIME_SEC_W-1:0] sec,
    output [`CPG_TIME_SUB_W-1:0] sub,
    output [`CPG_TIME_SUB_W-1:0] rate,
    output                       changed,
    output                       stepped
);

  localparam SW = `CPG_TIME_SUB_W;
  localparam TW = `CPG_TIME_SEC_W;

  reg  [`CPG_COUNT_W-1:0] count_reg;
  reg  [            31:0] high_next_reg;
  reg                     valid_reg;
  reg  [          TW-1:0] sec_reg;
  reg  [          SW-1:0] sub_reg;
  reg  [          SW-1:0] rate_reg;
  reg  [          SW-1:0] rate_less_reg;
  reg  [          SW-1:0] rate_room_reg;
  reg                     due_reg;
  reg  [          SW-1:0] inc_reg;
  reg  [          SW-1:0] inc_less_reg;
  reg  [          SW-1:0] inc_room_reg;
  reg                     changed_reg;
  reg                     stepped_reg;
  wire [          TW-1:0] inc_sec;
  wire                    wrap;
  wire [          SW-1:0] sub_plain;
  wire [          SW-1:0] sub_wrapped;
  wire [          TW-1:0] sec_plain;
  wire [          TW-1:0] sec_carry;
  wire                    apply_set;
  wire                    apply_step;

  // increment for this advance
  assign apply_set  = advance & due_reg & change_is_set;
  assign apply_step = advance & due_reg & !change_is_set;
  assign inc_sec    = due_reg ? change_sec : {TW{1'b0}};

  // The high half of the count takes its carry from a register that holds it
  // plus one, so an advance is a 32-bit increment.
  wire [32:0] low_next = {1'b0, count_reg[31:0]} + 33'd1;

  // The increments of the next advance are kept in registers, chosen by the
  // due flag and the rate as they will be, so the sums start at registers.
  // While a change is due its values hold still, because the change unit
  // takes no command while one is pending.
  wire due_next = !init & change_valid &
      (advance ? (count_reg == change_before2) : (count_reg == change_before));
  wire rate_load = !init & (apply_set | apply_step);

  always @(posedge clk) begin
    if (!rst_n) begin
      inc_reg      <= `CPG_TIME_RATE_ONE;
      inc_less_reg <= `CPG_TIME_RATE_ONE - `CPG_TIME_SECOND;
      inc_room_reg <= `CPG_TIME_SECOND - `CPG_TIME_RATE_ONE;
    end else begin
      inc_reg      <= due_next ? change_sub : (rate_load ? change_rate : rate_reg);
      inc_less_reg <= due_next ? change_sub_less : (rate_load ? change_rate_less : rate_less_reg);
      inc_room_reg <= due_next ? change_sub_room : (rate_load ? change_rate_room : rate_room_reg);
    end
  end

  // T + inc, with the wrap chosen from the registered state
  assign wrap        = (sub_reg >= inc_room_reg);
  assign sub_plain   = sub_reg + inc_reg;
  assign sub_wrapped = sub_reg + inc_less_reg;
  assign sec_plain   = sec_reg + inc_sec;
  assign sec_carry   = sec_reg + inc_sec + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg     <= {`CPG_COUNT_W{1'b0}};
      high_next_reg <= 32'd1;
      valid_reg     <= 1'b0;
      sec_reg       <= {TW{1'b0}};
      sub_reg       <= {SW{1'b0}};
      rate_reg      <= `CPG_TIME_RATE_ONE;
      rate_less_reg <= `CPG_TIME_RATE_ONE - `CPG_TIME_SECOND;
      rate_room_reg <= `CPG_TIME_SECOND - `CPG_TIME_RATE_ONE;
      due_reg       <= 1'b0;
      changed_reg   <= 1'b0;
      stepped_reg   <= 1'b0;
    end else if (init) begin
      count_reg     <= init_count;
      high_next_reg <= init_count[`CPG_COUNT_W-1:32] + 32'd1;
      valid_reg     <= 1'b0;
      due_reg       <= 1'b0;
      changed_reg   <= 1'b0;
      stepped_reg   <= 1'b0;
    end else begin
      changed_reg <= advance & (due_reg | wrap);
      stepped_reg <= advance & due_reg;
      if (advance) begin
        count_reg <= {low_next[32] ? high_next_reg : count_reg[`CPG_COUNT_W-1:32], low_next[31:0]};
        if (low_next[32]) begin
          high_next_reg <= high_next_reg + 32'd1;
        end
        due_reg <= change_valid & (count_reg == change_before2);
      end else begin
        due_reg <= change_valid & (count_reg == change_before);
      end

      if (apply_set) begin
        valid_reg <= 1'b1;
        sec_reg   <= change_sec;
        sub_reg   <= change_sub;
      end else if (advance) begin
        sec_reg <= wrap ? sec_carry : sec_plain;
        sub_reg <= wrap ? sub_wrapped : sub_plain;
      end

      if (apply_set | apply_step) begin
        rate_reg      <= change_rate;
        rate_less_reg <= change_rate_less;
        rate_room_reg <= change_rate_room;
      end
    end
  end

  assign count      = count_reg;
  assign time_valid = valid_reg;
  assign sec        = sec_reg;
  assign sub        = sub_reg;
  assign rate       = rate_reg;
  assign changed    = changed_reg;
  assign stepped    = stepped_reg;

endmodule
