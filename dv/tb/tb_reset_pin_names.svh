// The ten AXI valid and ready pins held low in reset, and their names from bit 0
localparam integer RESET_PIN_COUNT = 10;

function automatic string reset_pin_name(input integer index);
  case (index)
    0: return "m_axi_rready";
    1: return "m_axi_arvalid";
    2: return "m_axi_bready";
    3: return "m_axi_wvalid";
    4: return "m_axi_awvalid";
    5: return "s_axil_rvalid";
    6: return "s_axil_arready";
    7: return "s_axil_bvalid";
    8: return "s_axil_wready";
    default: return "s_axil_awready";
  endcase
endfunction
