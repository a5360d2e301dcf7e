// Event tag FIFO.
//
// Tags arrive from the fe side in count order and wait in a register FIFO
// until the trailing integrator reaches their count, where we add T. A tag
// whose count the trailing integrator has already passed, or that predates a
// time break, is completed without a valid time. Software reads the head and
// pops it.
`include "cpg_defs.vh"
`include "cpg_time_defs.vh"

module cpg_time_event (
    input clk,
    input rst_n,

    input time_break,

    input                    event_valid,
    input [`CPG_COUNT_W-1:0] event_count,

    input [   `CPG_COUNT_W-1:0] trail_count,
    input                       trail_valid,
    input [`CPG_TIME_SEC_W-1:0] trail_sec,
    input [`CPG_TIME_SUB_W-1:0] trail_sub,

    input                        pop,
    input                        overflow_clear,
    output [                3:0] ready_count,
    output                       overflow,
    output                       completed,
    output [   `CPG_COUNT_W-1:0] head_count,
    output [`CPG_TIME_SEC_W-1:0] head_sec,
    output [`CPG_TIME_SUB_W-1:0] head_sub,
    output                       head_valid
);

  localparam DEPTH = `CPG_TIME_EVENT_DEPTH;
  localparam PW = 4;

  reg  [   `CPG_COUNT_W-1:0] count_mem      [0:DEPTH-1];
  reg  [`CPG_TIME_SEC_W-1:0] sec_mem        [0:DEPTH-1];
  reg  [`CPG_TIME_SUB_W-1:0] sub_mem        [0:DEPTH-1];
  reg  [          DEPTH-1:0] valid_mem;
  reg  [          DEPTH-1:0] generation_mem;

  reg  [             PW-1:0] write_ptr_reg;
  reg  [             PW-1:0] tag_ptr_reg;
  reg  [             PW-1:0] read_ptr_reg;
  reg                        generation_reg;
  reg                        overflow_reg;
  reg                        completed_reg;

  wire [             PW-1:0] used;
  wire [             PW-1:0] ready;
  wire                       full;
  wire                       push;
  wire                       waiting;
  wire [   `CPG_COUNT_W-1:0] tag_count;
  wire                       stale;
  wire                       at_count;
  wire                       passed;
  wire                       complete;

  assign used  = write_ptr_reg - read_ptr_reg;
  assign ready = tag_ptr_reg - read_ptr_reg;
  assign full  = (used == DEPTH[PW-1:0]);
  assign push  = event_valid & !full;

  // arrival
  always @(posedge clk) begin
    if (push) begin
      count_mem[write_ptr_reg[PW-2:0]]      <= event_count;
      generation_mem[write_ptr_reg[PW-2:0]] <= generation_reg;
    end
  end

  // time at the tag's count
  assign waiting   = (tag_ptr_reg != write_ptr_reg);
  assign tag_count = count_mem[tag_ptr_reg[PW-2:0]];
  assign stale     = (generation_mem[tag_ptr_reg[PW-2:0]] != generation_reg);
  assign at_count  = (tag_count == trail_count);
  assign passed    = (tag_count < trail_count);
  assign complete  = waiting & (stale | at_count | passed);

  always @(posedge clk) begin
    if (complete) begin
      sec_mem[tag_ptr_reg[PW-2:0]]   <= trail_sec;
      sub_mem[tag_ptr_reg[PW-2:0]]   <= trail_sub;
      valid_mem[tag_ptr_reg[PW-2:0]] <= !stale & at_count & trail_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg  <= {PW{1'b0}};
      tag_ptr_reg    <= {PW{1'b0}};
      read_ptr_reg   <= {PW{1'b0}};
      generation_reg <= 1'b0;
      overflow_reg   <= 1'b0;
      completed_reg  <= 1'b0;
    end else begin
      completed_reg <= complete;
      if (push) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (event_valid & full) begin
        overflow_reg <= 1'b1;
      end else if (overflow_clear) begin
        overflow_reg <= 1'b0;
      end
      if (complete) begin
        tag_ptr_reg <= tag_ptr_reg + 1'b1;
      end
      if (pop & (ready != {PW{1'b0}})) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (time_break) begin
        generation_reg <= !generation_reg;
      end
    end
  end

  assign ready_count = ready;
  assign overflow    = overflow_reg;
  assign completed   = completed_reg;
  assign head_count  = count_mem[read_ptr_reg[PW-2:0]];
  assign head_sec    = sec_mem[read_ptr_reg[PW-2:0]];
  assign head_sub    = sub_mem[read_ptr_reg[PW-2:0]];
  assign head_valid  = valid_mem[read_ptr_reg[PW-2:0]];

endmodule
