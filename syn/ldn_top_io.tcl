# Loden-RL pin placement of the whole design

# Keep rst_n, every valid and ready, irq and the request timestamp together on one
# edge. rst_n feeds the open registers of the port groups, every valid, ready and irq
# leaves from a register, and the timestamp reaches the time gate registers fixed
# beside these pins through the compare. No input reaches an output.
set handshake_pins {
  rst_n irq
  s_req_tvalid s_req_tready m_dec_tvalid m_dec_tready
  s_axil_awvalid s_axil_awready s_axil_wvalid s_axil_wready s_axil_bvalid s_axil_bready
  s_axil_arvalid s_axil_arready s_axil_rvalid s_axil_rready
  m_axi_awvalid m_axi_awready m_axi_wvalid m_axi_wready m_axi_bvalid m_axi_bready
}
for {set bit 184} {$bit < 248} {incr bit} {
  lappend handshake_pins "s_req_tdata\[$bit\]"
}

set_io_pin_constraint -pin_names $handshake_pins -region left:480-580 -group
