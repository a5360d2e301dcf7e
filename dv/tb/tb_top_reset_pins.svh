// AXI valid and ready pins in core reset, included inside tb_top

`include "tb_reset_pin_names.svh"

localparam realtime RESET_PIN_DELAY_NS = 0.001;

wire [RESET_PIN_COUNT-1:0] reset_pins = {
  s_axil_awready,
  s_axil_wready,
  s_axil_bvalid,
  s_axil_arready,
  s_axil_rvalid,
  m_axi_awvalid,
  m_axi_wvalid,
  m_axi_bready,
  m_axi_arvalid,
  m_axi_rready
};

// The window opens when rst_n falls and closes on the rising edge after which
// the units' own reset is released, which is edge reset_sync_edges - 1 counted
// from edge 0 (the first edge that samples rst_n high). Every check runs 1 ps
// after its event and asks whether the window was open at the event, so a fall
// on a clock edge never races the design's response to it.
bit reset_window_open = 1'b0;
realtime reset_window_start = 0.0;
realtime reset_window_end = 0.0;
integer reset_release_edges = 0;
integer reset_falls_checked = 0;
integer reset_pin_faults = 0;
bit [RESET_PIN_COUNT-1:0] reset_pins_reported = '0;

function automatic bit reset_window_at(input realtime moment);
  return reset_window_start <= moment && (reset_window_open || reset_window_end > moment);
endfunction

// Outside a window an edge or a change needs no delayed check, which keeps
// the monitor cheap in long runs. A fall in the same time step is checked by
// the fall itself.
function automatic bit reset_window_closed_now();
  return !reset_window_open && reset_window_end <= $realtime;
endfunction

// Only the first fault of each pin in a window is reported, the rest are counted
task automatic check_reset_pins(input realtime moment, input string event_name);
  string pin;
  for (integer index = 0; index < RESET_PIN_COUNT; index++) begin
    if (reset_pins[index] !== 1'b0) begin
      reset_pin_faults++;
      if (!reset_pins_reported[index]) begin
        reset_pins_reported[index] = 1'b1;
        pin = reset_pin_name(index);
        fail($sformatf(
             "%s is %b in core reset, 1 ps after %s at %0.3f ns, core cycle %0d",
             pin,
             reset_pins[index],
             event_name,
             moment,
             core_cycles
             ));
      end
    end
  end
endtask

// A level wait also sees the power-on fall at time 0, whichever process runs first
initial begin
  forever begin
    wait (rst_n === 1'b0);
    reset_window_start  = $realtime;
    reset_window_open   = 1'b1;
    reset_release_edges = 0;
    reset_pins_reported = '0;
    #(RESET_PIN_DELAY_NS);
    check_reset_pins(reset_window_start, "the fall of rst_n");
    reset_falls_checked++;

    wait (rst_n === 1'b1);
    if (reset_sync_edges <= 0) begin
      reset_window_end  = $realtime;
      reset_window_open = 1'b0;
    end
  end
end

// Edges after the release
always @(posedge clk) begin
  if (reset_window_open && rst_n === 1'b1) begin
    reset_release_edges++;
    if (reset_release_edges >= reset_sync_edges) begin
      reset_window_end  = $realtime;
      reset_window_open = 1'b0;
    end
  end
end

always @(posedge clk or negedge clk) begin : reset_pin_edges
  realtime moment;
  bit rising;
  moment = $realtime;
  rising = clk;
  if (!reset_window_closed_now()) begin
    #(RESET_PIN_DELAY_NS);
    if (reset_window_at(moment))
      check_reset_pins(moment, rising ? "a rising edge of clk" : "a falling edge of clk");
  end
end

always @(reset_pins) begin : reset_pin_changes
  realtime moment;
  moment = $realtime;
  if (!reset_window_closed_now()) begin
    #(RESET_PIN_DELAY_NS);
    if (reset_window_at(moment)) check_reset_pins(moment, "a change of the AXI pins");
  end
end

function automatic string reset_pin_summary();
  return $sformatf(
      "reset pin monitor: falls of rst_n checked %0d, faults %0d",
      reset_falls_checked,
      reset_pin_faults
  );
endfunction
