// link_reset: reset of the design (both domains) together with a COMRESET in the middle of a
// frame from the drive, then in the middle of a frame from the host; after each the link must
// come up again and carry clean traffic both ways.
// The PHY model passes a COMRESET to the drive only once its bursts fill a Serial ATA OOB
// window, so the design stays in reset for a whole COMRESET.
task automatic reset_mid_frame();
  rst_n = 1'b0;
  tx_comreset = 1'b1;
  repeat (COMRESET_CYCLES) @(posedge phy_clk);
  // Release on a core clock edge, as before: never on a link clock edge (a race with the
  // link-domain reset synchronizer's first flop).
  @(posedge clk);
  tx_comreset = 1'b0;
  rst_n = 1'b1;
  sb.clear();
  host_txq.delete();
  repeat (10) @(posedge clk);
endtask

task automatic test_reset(int unsigned rate);
  int unsigned n;
  bring_up(rate);
  void'(drive_send(make_frame(2049, FIS_DATA, 1'b1)));
  n = 0;
  while (!(u_drive.link.state == L_SEND_DATA && u_drive.link.tx_idx > 300)) begin
    @(posedge phy_clk);
    if (++n > 200000) finish("drive frame did not start");
  end
  reset_mid_frame();
  bring_up(rate);
  host_send(make_frame(2049, FIS_DATA, 1'b0));
  n = 0;
  while (!(u_drive.link.state == L_RCV_DATA && u_drive.link.rx_data_cnt > 300)) begin
    @(posedge phy_clk);
    if (++n > 200000) finish("host frame did not start");
  end
  reset_mid_frame();
  bring_up(rate);
  for (int unsigned i = 0; i < 12; i++) begin
    throttle(2);
    host_send(make_frame(rand_len(), rand_type(), 1'b0));
    void'(drive_send(make_frame(rand_len(), FIS_DATA, 1'b1)));
  end
  wait_drained();
  if (sb.h2d_ok != 12 || sb.d2h_ok != 12) finish("traffic after reset incomplete");
  else finish();
endtask
