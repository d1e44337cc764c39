  // receive analyzer tests
  for (genvar p = 0; p < PORTS; p++) begin : g_rx_idle
    assign gmii_rxd[p] = {8{GMII_IDLE}};
    assign gmii_rxc[p] = 8'hFF;
  end

  task automatic run_rx_test(string name, output bit handled);
    handled = 0;
  endtask
