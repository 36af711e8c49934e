// SATA drive model of one port: device-side link layer (fa_drive_link), transport (FIS build,
// parse and checks) and an ATA device with a sparse media image (fa_drive_media).
//
// Connects to the drive side of fa_phy_model: on every dev_strobe slot it takes the host dword
// (dev_rx_*) and presents its next dword on dev_tx_* (taken by the PHY at the next slot).
// dev_reset (COMRESET received, hot plug) resets the device; after the link comes up it sends
// its signature in a D2H Register FIS. Commands: IDENTIFY DEVICE (PIO in), READ and WRITE DMA
// (EXT), READ and WRITE FPDMA QUEUED (D2H release, DMA Setup rounds per tag with buffer
// offsets, tag reordering, SDB completion, NCQ errors), READ LOG EXT page 10h, PIO data out
// (WRITE SECTORS / MULTIPLE), ATAPI PACKET with READ(10), FLUSH CACHE (EXT), SET FEATURES,
// SET MULTIPLE MODE; others are aborted. doc/dv_drive.rst describes the knobs.
// Everything received is checked (CRC, framing, FIS type and length, C bit, command sequence);
// a violation raises $error and counts in err_count (or link.err_count for link errors).
// Knobs and API: see the tasks and variables below; a test reaches them by hierarchical
// reference (for example u_drive.media.fill(...), u_drive.resp_delay = 100).
`timescale 1ns / 1ps
module fa_drive_model
  import fa_drive_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter int unsigned SEED = 1
) (
    // Clock: phy_clk of the port's PHY model
    input  logic        clk,
    // Slots and link state from the PHY model
    input  logic        dev_strobe,
    input  logic        dev_link_up,
    input  logic        dev_reset,
    // Host-to-device dword of the slot
    input  logic        dev_rx_valid,
    input  logic [31:0] dev_rx_data,
    input  logic [ 3:0] dev_rx_charisk,
    // Device-to-host dword for the next slot
    output logic [31:0] dev_tx_data,
    output logic [ 3:0] dev_tx_charisk
);

  // Behavioural model: each process updates its own state in program order at a clock edge and
  // drives values read by other processes with non-blocking assignments; model state starts
  // at its declared value (there is no reset pin).
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off PROCASSINIT */

  localparam int unsigned NCQ_TAGS = 32;
  // ATA commands of the PIO data-out and ATAPI paths (ATA8-ACS), the ATAPI READ(10) operation
  // code and interrupt reason (SCSI MMC; Serial ATA, ATAPI over the packet protocol).
  localparam bit [7:0] ATA_WRITE_SECTORS = 8'h30;
  localparam bit [7:0] ATA_WRITE_SECTORS_EXT = 8'h34;
  localparam bit [7:0] ATA_WRITE_MULTIPLE = 8'hC5;
  localparam bit [7:0] ATA_WRITE_MULTIPLE_EXT = 8'h39;
  localparam bit [7:0] ATA_SET_MULTIPLE = 8'hC6;
  localparam bit [7:0] ATA_PACKET = 8'hA0;
  localparam bit [7:0] SCSI_READ10 = 8'h28;
  localparam int unsigned ATAPI_CDB_BYTES = 12;
  localparam bit [7:0] ATAPI_IREASON_DONE = 8'h03;  // I/O = 1, C/D = 1: status phase

  typedef struct {
    bit          write;
    bit [47:0]   lba;
    int unsigned sectors;
    int unsigned done_dw;
    bit [3:0]    pmp;
    bit          fail;
    bit [7:0]    fail_status;
    bit [7:0]    fail_error;
  } ncq_entry_t;

  // -----------------------------------------------------------------------------------------------
  // Objects
  // -----------------------------------------------------------------------------------------------
  fa_drive_link link;
  fa_drive_media media;

  // -----------------------------------------------------------------------------------------------
  // Knobs
  // -----------------------------------------------------------------------------------------------
  bit [31:0] signature = 32'h0000_0101;  // {LBA high, LBA mid, LBA low, sector count}
  bit sig_irq = 1'b0;  // I bit of the signature FIS
  int unsigned resp_delay = 16;  // slots from command receipt to the first response FIS
  int unsigned data_fis_bytes = 8192;  // payload per Data FIS sent (multiple of 4, <= 8192)
  int unsigned tx_retry_max = 1;  // resends of a non-data FIS answered with R_ERRp
  int unsigned data_timeout = 2_000_000;  // slots to wait for a host Data FIS
  bit allow_ctrl_fis = 1'b1;  // accept C=0 FIS that set or clear SRST
  bit device_en = 1'b1;  // 0: link layer only; a test takes frames from link.rx_q itself
  bit quiet = 1'b0;  // errors are counted and printed, not raised
  // one-shot and counted knobs
  bit err_next_cmd = 1'b0;  // the next command ends with err_status / err_error
  bit [7:0] err_status = ATA_STS_GOOD | ATA_STS_ERR;
  bit [7:0] err_error = ATA_ERR_ABRT;
  int unsigned err_after_dw = 0;  // for a failing read: payload dwords sent before the error
  int unsigned no_answer_next = 0;  // ignore the next n commands completely
  int unsigned corrupt_crc_next = 0;  // corrupt the CRC of the next n FISes sent
  bit [7:0] corrupt_crc_type = 8'h00;  // only FISes of this type (0: any)
  // queued commands
  int unsigned ncq_order = 0;  // 0: arrival order, 1: newest first, 2: random, 3: LBA elevator
  bit ncq_interleave = 1'b0;  // one Data FIS per DMA Setup round, switching tags between them
  int unsigned ncq_round_bytes = 0;  // bytes per DMA Setup round (multiple of 4; 0: all)
  int unsigned ncq_round_rand = 0;  // non-zero: each round 4 .. this many bytes (random)
  bit ncq_auto_activate = 1'b0;  // A bit in DMA Setup for writes (no first DMA Activate)
  int unsigned ncq_gather = 0;  // slots to wait for more commands before a data phase
  int unsigned ncq_sdb_batch = 1;  // completions gathered per SDB FIS
  bit ncq_release_irq = 1'b0;  // I bit of the D2H FIS that releases a queued command
  int unsigned ncq_max_tags = NCQ_TAGS;  // queue depth (IDENTIFY word 75)
  bit ncq_sdb_irq = 1'b1;  // I bit of a completion SDB
  int unsigned ncq_sdb_notify_next = 0;  // the next n completion SDBs carry N = 1
  bit ncq_dsetup_irq = 1'b0;  // I bit of DMA Setup
  bit [31:0] ncq_fail_tags = '0;  // these tags fail when served (err_status / err_error)
  // Collision knobs: with ncq_sdb_hold set, a completion SDB waits (ncq_sdb_waiting = 1) until
  // the test clears ncq_sdb_hold, and leaves at the next slot; ncq_rel_hold and
  // ncq_rel_waiting do the same for the D2H Register FIS that releases a queued command.
  bit ncq_sdb_hold = 1'b0;
  bit ncq_sdb_waiting = 1'b0;
  bit ncq_rel_hold = 1'b0;
  bit ncq_rel_waiting = 1'b0;
  // Non-queued commands received while queued ones are outstanding are aborted (D2H with ERR
  // and ABRT, every queued command dropped, as a drive does) and counted in nonq_rejects;
  // nonq_reject_err = 1 also counts them as protocol errors (the HBA must not send them).
  bit nonq_reject_err = 1'b1;
  // PIO data out and ATAPI
  int unsigned multi_sectors = 4;  // DRQ block of WRITE MULTIPLE (SET MULTIPLE MODE)
  int unsigned atapi_block_bytes = 2048;  // logical block of the ATAPI READ(10)

  // -----------------------------------------------------------------------------------------------
  // Counters and records (read by tests)
  // -----------------------------------------------------------------------------------------------
  int unsigned err_count = 0;
  int unsigned cmd_count = 0;
  int unsigned cmd_by_op[256];
  int unsigned ctrl_fis_count = 0;
  int unsigned rx_fis_count = 0;
  int unsigned rx_data_fis = 0;
  int unsigned rx_bad_frames = 0;
  int unsigned tx_fis_count = 0;
  int unsigned tx_data_fis = 0;
  int unsigned tx_fail = 0;
  int unsigned sig_count = 0;
  int unsigned ncq_cmds = 0;
  int unsigned ncq_done = 0;
  int unsigned sdb_count = 0;
  int unsigned reset_count = 0;
  /* verilator lint_off UNUSEDSIGNAL */  // records read by tests
  h2d_fis_t last_h2d;
  bit last_h2d_valid = 1'b0;
  bit last_tx_ok = 1'b0;  // link result of the last status FIS sent (send_status)
  /* verilator lint_on UNUSEDSIGNAL */
  dw_q_t rx_fis_log[$];  // every FIS answered with R_OKp, in order (tests may clear it)
  bit log_rx_fis = 1'b1;
  // Non-data FISes the host answered with R_OKp, in order (tests may clear it): what the
  // reference model predicts the received-FIS region and the registers from.
  dw_q_t tx_fis_log[$];
  // Command and queued-command records: commands received in order (the tag of a queued one,
  // NCQ_TAGS for a non-queued one), DMA Setup rounds, tags in completion order, SActive bits
  // of each SDB, non-queued commands rejected.
  typedef struct {
    int unsigned tag;
    int unsigned offset;    // bytes
    int unsigned count;     // bytes
    bit          write;
    bit          auto_act;
  } dsetup_rec_t;
  dsetup_rec_t dsetup_log[$];
  int unsigned rx_cmd_log[$];
  int unsigned ncq_done_log[$];
  bit [31:0] sdb_log[$];
  int unsigned nonq_rejects = 0;
  int unsigned ncq_peak = 0;  // most queued commands outstanding at once
  int unsigned pio_out_blocks = 0;  // DRQ blocks received by PIO data-out commands
  int unsigned atapi_cmds = 0;
  bit [7:0] atapi_last_cdb[16];

  // -----------------------------------------------------------------------------------------------
  // Device state
  // -----------------------------------------------------------------------------------------------
  int unsigned epoch = 0;  // incremented by every device reset
  int unsigned cur_epoch = 0;
  bit abort_cmd = 1'b0;
  bit sig_pending = 1'b0;
  bit in_srst = 1'b0;
  h2d_fis_t cmd_q[$];
  dw_q_t data_q[$];
  ncq_entry_t ncq[NCQ_TAGS];
  bit [31:0] ncq_active = '0;
  bit [31:0] sdb_pending = '0;
  int unsigned ncq_arrival[$];
  bit ncq_err_state = 1'b0;
  bit ncq_err_nq = 1'b0;  // the error was a rejected non-queued command
  ncq_entry_t ncq_err_entry;
  bit [4:0] ncq_err_tag = '0;
  bit [31:0] rng = 32'h6A09_E667 ^ SEED ^ (PORT << 12);

  initial begin
    link  = new($sformatf("drive%0d", PORT), 32'hBB67_AE85 ^ SEED ^ PORT);
    media = new(32'hA5A5_0000 ^ (PORT << 24));
    foreach (cmd_by_op[i]) cmd_by_op[i] = 0;
    dev_tx_data = PRIM_ALIGN;
    dev_tx_charisk = CHARISK_PRIM;
  end

  function automatic void drv_err(string msg);
    err_count++;
    if (quiet) $display("[drive%0d] device protocol error: %s", PORT, msg);
    else $error("[drive%0d] device protocol error: %s", PORT, msg);
  endfunction

  // Total errors of the model (device and link).
  function automatic int unsigned errors();
    return err_count + link.err_count;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Link layer clocking and device reset
  // -----------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    bit [31:0] d;
    bit [ 3:0] k;
    if (dev_reset) begin
      reset_count++;
      epoch++;
      link.reset();
    end
    if (dev_strobe) begin
      link.step(dev_link_up, dev_rx_valid, dev_rx_data, dev_rx_charisk, d, k);
      dev_tx_data <= d;
      dev_tx_charisk <= k;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // API for tests
  // -----------------------------------------------------------------------------------------------
  function automatic void set_hold_rx(int unsigned every, int unsigned len,
                                      int unsigned rand_pm = 0);
    link.rx_hold_every = every;
    link.rx_hold_len   = len;
    link.rx_hold_rand  = rand_pm;
  endfunction

  function automatic void set_hold_tx(int unsigned every, int unsigned len,
                                      int unsigned rand_pm = 0);
    link.tx_hold_every = every;
    link.tx_hold_len   = len;
    link.tx_hold_rand  = rand_pm;
  endfunction

  function automatic void set_cmd_error(bit [7:0] status, bit [7:0] error,
                                        int unsigned after_dw = 0);
    err_next_cmd = 1'b1;
    err_status = status;
    err_error = error;
    err_after_dw = after_dw;
  endfunction

  function automatic void corrupt_next_crc(int unsigned n, bit [7:0] fis_type_only = 8'h00);
    corrupt_crc_next = n;
    corrupt_crc_type = fis_type_only;
  endfunction

  function automatic void rerr_next_rx(int unsigned n);
    link.rerr_next = n;
  endfunction

  // Queue a raw FIS for transmission (link tests); returns the frame to watch.
  function automatic fa_drive_frame send_raw(dw_q_t fis);
    fa_drive_frame f;
    f = new();
    f.dw = fis;
    link.send(f);
    return f;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Waiting tasks of the device thread (abort_cmd is set when the device is reset)
  // -----------------------------------------------------------------------------------------------
  task automatic tick();
    @(posedge clk);
    dispatch_rx();
    if (epoch != cur_epoch) abort_cmd = 1'b1;
  endtask

  task automatic wait_slots(int unsigned n);
    int unsigned c;
    c = 0;
    while (c < n && !abort_cmd) begin
      tick();
      if (dev_strobe) c++;
    end
  endtask

  // Send one FIS and wait for its link result. Non-data FISes answered with R_ERRp are resent
  // up to tx_retry_max times. ok=1 when the host answered R_OKp; sent_dw = dwords sent.
  task automatic send_fis(dw_q_t fis, output bit ok, output int unsigned sent_dw);
    fa_drive_frame f;
    int unsigned tries;
    bit [7:0] ty;
    ok = 1'b0;
    sent_dw = 0;
    tries = 0;
    ty = fis[0][7:0];
    forever begin
      f = new();
      f.dw = fis;
      if (corrupt_crc_next > 0 && (corrupt_crc_type == 8'h00 || corrupt_crc_type == ty)) begin
        corrupt_crc_next--;
        f.corrupt_crc = 1'b1;
      end
      link.send(f);
      tx_fis_count++;
      if (ty == FIS_DATA) tx_data_fis++;
      while (!f.done && !abort_cmd) tick();
      if (abort_cmd) return;
      sent_dw = f.sent_dw;
      if (f.status == FR_OK) begin
        ok = 1'b1;
        if (ty != FIS_DATA) tx_fis_log.push_back(fis);
        return;
      end
      tx_fail++;
      if (ty == FIS_DATA || tries >= tx_retry_max || f.status == FR_LINK_DOWN) return;
      tries++;
    end
  endtask

  // Send a FIS whose link result only matters to the host (status FISes): the result is kept
  // in last_tx_ok.
  task automatic send_status(dw_q_t fis);
    int unsigned n;
    send_fis(fis, last_tx_ok, n);
    if (n > fis.size()) drv_err("link layer sent more dwords than the FIS holds");
  endtask

  task automatic send_d2h(bit [7:0] status, bit [7:0] error, bit i, bit [3:0] pmp,
                          bit [47:0] lba = '0, bit [15:0] count = '0);
    d2h_fis_t f;
    f.pmp = pmp;
    f.i = i;
    f.status = status;
    f.error = error;
    f.lba = lba;
    f.device = 8'h00;
    f.count = count;
    send_status(build_d2h(f));
  endtask

  // -----------------------------------------------------------------------------------------------
  // Receive dispatch: every frame the link layer finished goes through here
  // -----------------------------------------------------------------------------------------------
  function automatic void dispatch_rx();
    fa_drive_frame f;
    h2d_fis_t h;
    while (device_en && link.rx_q.size() > 0) begin
      f = link.rx_q.pop_front();
      if (!f.answered_ok) begin
        rx_bad_frames++;
        continue;
      end
      rx_fis_count++;
      if (log_rx_fis) rx_fis_log.push_back(f.dw);
      case (f.dw[0][7:0])
        FIS_H2D_REG: begin
          h = parse_h2d(f.dw);
          last_h2d = h;
          last_h2d_valid = 1'b1;
          if (h.c) cmd_q.push_back(h);
          else control_fis(h);
        end
        FIS_DATA: begin
          rx_data_fis++;
          data_q.push_back(f.dw);
        end
        default: drv_err($sformatf("unsupported FIS type %02h from host", f.dw[0][7:0]));
      endcase
    end
  endfunction

  // C=0: device control. Only the SRST sequence (set, then clear) is meaningful.
  function automatic void control_fis(h2d_fis_t h);
    ctrl_fis_count++;
    if (!allow_ctrl_fis) begin
      drv_err("H2D Register FIS without the C bit");
      return;
    end
    if ((h.control & ATA_CTL_SRST) != 8'h00) begin
      in_srst = 1'b1;
    end else if (in_srst) begin
      in_srst = 1'b0;
      epoch++;  // soft reset: abort everything, then send the signature
    end else begin
      drv_err("H2D Register FIS without the C bit and without an SRST change");
    end
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Device thread
  // -----------------------------------------------------------------------------------------------
  function automatic void device_reset_state();
    cmd_q.delete();
    data_q.delete();
    ncq_active  = '0;
    sdb_pending = '0;
    ncq_arrival.delete();
    ncq_err_state = 1'b0;
    ncq_sdb_waiting = 1'b0;
    ncq_rel_waiting = 1'b0;
    abort_cmd = 1'b0;
    sig_pending = 1'b1;
  endfunction

  initial begin
    forever begin
      tick();
      if (cur_epoch != epoch) begin
        cur_epoch = epoch;
        device_reset_state();
        continue;
      end
      if (!dev_link_up || in_srst || !device_en) continue;
      if (sig_pending) begin
        send_d2h(ATA_STS_GOOD, 8'h01, sig_irq, 4'h0, {24'd0, signature[31:8]}, {8'd0, signature[7:0]
                 });
        if (!abort_cmd) begin
          sig_pending = 1'b0;
          sig_count++;
        end
        continue;
      end
      if (cmd_q.size() > 0) begin
        exec_cmd(cmd_q.pop_front());
        continue;
      end
      if (ncq_active != '0) ncq_service();
    end
  end

  // -----------------------------------------------------------------------------------------------
  // Non-queued commands
  // -----------------------------------------------------------------------------------------------
  // Sector of payload dword dw of a transfer that starts at lba.
  function automatic longint unsigned sector_of(bit [47:0] lba, int unsigned dw);
    return 64'(lba) + 64'(dw / SECTOR_DW);
  endfunction

  function automatic bit is_ncq(bit [7:0] op);
    return op == ATA_READ_FPDMA || op == ATA_WRITE_FPDMA;
  endfunction

  task automatic exec_cmd(h2d_fis_t h);
    int unsigned sectors;
    bit ext;
    cmd_count++;
    cmd_by_op[h.command]++;
    if (no_answer_next > 0) begin
      no_answer_next--;
      return;
    end
    if (is_ncq(h.command)) begin
      ncq_queue(h);
      return;
    end
    rx_cmd_log.push_back(NCQ_TAGS);
    if (ncq_active != '0 || ncq_arrival.size() != 0) begin
      nonq_reject(h);
      return;
    end
    wait_slots(resp_delay);
    if (abort_cmd) return;
    ext = (h.command == ATA_READ_DMA_EXT || h.command == ATA_WRITE_DMA_EXT);
    if (ext) sectors = (h.count == 0) ? 65536 : int'(h.count);
    else sectors = (h.count[7:0] == 0) ? 256 : int'(h.count[7:0]);
    if (err_next_cmd && h.command != ATA_READ_DMA_EXT && h.command != ATA_READ_DMA) begin
      err_next_cmd = 1'b0;
      send_d2h(err_status, err_error, 1'b1, h.pmp, h.lba);
      return;
    end
    case (h.command)
      ATA_IDENTIFY: pio_in(identify_data(), h.pmp);
      ATA_READ_DMA_EXT: read_dma(h.lba, sectors, h.pmp);
      ATA_READ_DMA: read_dma({20'd0, h.device[3:0], h.lba[23:0]}, sectors, h.pmp);
      ATA_WRITE_DMA_EXT: write_dma(h.lba, sectors, h.pmp);
      ATA_WRITE_DMA: write_dma({20'd0, h.device[3:0], h.lba[23:0]}, sectors, h.pmp);
      ATA_FLUSH_EXT, ATA_FLUSH, ATA_SET_FEATURES: send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, h.pmp);
      ATA_READ_LOG_EXT: read_log(h);
      ATA_WRITE_SECTORS, ATA_WRITE_SECTORS_EXT: pio_out(h, 1);
      ATA_WRITE_MULTIPLE, ATA_WRITE_MULTIPLE_EXT: pio_out(h, multi_sectors);
      ATA_SET_MULTIPLE: begin
        multi_sectors = (h.count[7:0] == 0) ? 1 : int'(h.count[7:0]);
        send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, h.pmp);
      end
      ATA_PACKET: atapi_packet(h);
      default: send_d2h(ATA_STS_GOOD | ATA_STS_ERR, ATA_ERR_ABRT, 1'b1, h.pmp);
    endcase
  endtask

  // Data FISes of at most data_fis_bytes from the media, then D2H status.
  task automatic read_dma(bit [47:0] lba, int unsigned sectors, bit [3:0] pmp);
    int unsigned total;
    int unsigned lim;
    bit fail;
    bit ok;
    total = sectors * SECTOR_DW;
    lim   = total;
    fail  = 1'b0;
    if (err_next_cmd) begin
      err_next_cmd = 1'b0;
      fail = 1'b1;
      lim = (err_after_dw < total) ? err_after_dw : total;
    end
    send_payload(lba, 0, lim, pmp, ok);
    if (abort_cmd) return;
    if (!ok) send_d2h(ATA_STS_GOOD | ATA_STS_ERR, ATA_ERR_ICRC | ATA_ERR_ABRT, 1'b1, pmp, lba);
    else if (fail) send_d2h(err_status, err_error, 1'b1, pmp, lba);
    else send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, pmp);
  endtask

  // Payload dwords [off, off+n) of the stream that starts at lba, in Data FISes of at most
  // data_fis_bytes. A Data FIS cut short by DMATp is continued in the next one.
  task automatic send_payload(bit [47:0] lba, int unsigned off, int unsigned n, bit [3:0] pmp,
                              output bit ok);
    int unsigned pos;
    int unsigned chunk;
    int unsigned max_dw;
    int unsigned sent;
    dw_q_t pl;
    ok = 1'b1;
    max_dw = data_fis_bytes / 4;
    if (max_dw == 0 || max_dw > FIS_DATA_MAX_DW) max_dw = FIS_DATA_MAX_DW;
    pos = off;
    while (pos < off + n) begin
      chunk = off + n - pos;
      if (chunk > max_dw) chunk = max_dw;
      pl.delete();
      for (int unsigned i = 0; i < chunk; i++) begin
        pl.push_back(media.read_dword(sector_of(lba, pos + i), (pos + i) % SECTOR_DW));
      end
      media.reads += 64'(chunk);
      send_fis(build_data(pmp, pl), ok, sent);
      if (abort_cmd || !ok) begin
        ok = 1'b0;
        return;
      end
      // sent counts the header dword.
      pos += (sent > 1) ? sent - 1 : 0;
    end
  endtask

  // DMA Activate, host Data FIS, repeated until all sectors arrived; then D2H status.
  task automatic write_dma(bit [47:0] lba, int unsigned sectors, bit [3:0] pmp);
    int unsigned got;
    receive_payload(lba, 0, sectors * SECTOR_DW, pmp, 1'b0, got);
    if (abort_cmd) return;
    if (got != sectors * SECTOR_DW) return;
    send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, pmp);
  endtask

  // Receive payload dwords [off, off+n) for the stream at lba. skip_first_act: the first DMA
  // Activate is implied (DMA Setup with the A bit).
  task automatic receive_payload(bit [47:0] lba, int unsigned off, int unsigned n, bit [3:0] pmp,
                                 bit skip_first_act, output int unsigned got);
    dw_q_t d;
    int unsigned len;
    int unsigned waited;
    bit first;
    got   = 0;
    first = 1'b1;
    while (got < n) begin
      if (!(first && skip_first_act)) begin
        send_status(build_dma_act(pmp));
        if (abort_cmd) return;
        if (!last_tx_ok) begin
          drv_err("DMA Activate FIS not accepted by the host");
          return;
        end
      end
      first  = 1'b0;
      waited = 0;
      while (data_q.size() == 0 && !abort_cmd) begin
        tick();
        waited++;
        if (waited > data_timeout) begin
          drv_err("timeout waiting for a host Data FIS");
          return;
        end
      end
      if (abort_cmd) return;
      d   = data_q.pop_front();
      len = d.size() - 1;
      if (fis_pmp(d) != pmp) drv_err($sformatf("Data FIS PMP %0d, expected %0d", fis_pmp(d), pmp));
      if (len > n - got) begin
        drv_err($sformatf("host Data FIS of %0d dwords, only %0d expected", len, n - got));
        len = n - got;
      end
      for (int unsigned i = 0; i < len; i++) begin
        media.write_dword(sector_of(lba, off + got + i), (off + got + i) % SECTOR_DW, d[1+i]);
      end
      media.writes += 64'(len);
      got += len;
    end
  endtask

  // PIO data in: PIO Setup (D=1, I=1, status DRQ, ending status good), then one Data FIS.
  task automatic pio_in(dw_q_t payload, bit [3:0] pmp);
    send_status(build_pio_setup(
                pmp,
                1'b1,
                1'b1,
                ATA_STS_DRDY | ATA_STS_DSC | ATA_STS_DRQ,
                8'h00,
                ATA_STS_GOOD,
                16'(payload.size() * 4)
                ));
    if (abort_cmd || !last_tx_ok) return;
    send_status(build_data(pmp, payload));
  endtask

  // -----------------------------------------------------------------------------------------------
  // IDENTIFY DEVICE data and NCQ error log
  // -----------------------------------------------------------------------------------------------
  function automatic void put_string(ref bit [15:0] w[256], input int unsigned first_word,
                                     input int unsigned words, input string s);
    bit [7:0] c0;
    bit [7:0] c1;
    for (int unsigned i = 0; i < words; i++) begin
      c0 = (2 * i < s.len()) ? s[2*i] : 8'h20;
      c1 = (2 * i + 1 < s.len()) ? s[2*i+1] : 8'h20;
      w[first_word+i] = {c0, c1};  // first character in the high byte
    end
  endfunction

  // Words to dwords with the checksum in byte 511; ident_sig: byte 510 holds the IDENTIFY
  // data's signature A5h (0 for a log page).
  function automatic dw_q_t words_to_dw(bit [15:0] w[256], bit ident_sig = 1'b1);
    dw_q_t d;
    bit [7:0] sum;
    sum = 8'h00;
    w[255][7:0] = ident_sig ? 8'hA5 : 8'h00;
    for (int unsigned i = 0; i < 255; i++) sum += w[i][7:0] + w[i][15:8];
    sum += w[255][7:0];
    w[255][15:8] = -sum;
    for (int unsigned i = 0; i < 128; i++) d.push_back({w[2*i+1], w[2*i]});
    return d;
  endfunction

  function automatic dw_q_t identify_data();
    bit [15:0] w[256];
    bit [31:0] cap28;
    string serial;
    serial = $sformatf("FADRV%04d", PORT);
    foreach (w[i]) w[i] = 16'h0000;
    cap28 = (media.capacity > 64'h0FFF_FFFF) ? 32'h0FFF_FFFF : media.capacity[31:0];
    w[0]  = 16'h0040;
    w[1]  = 16'h3FFF;
    w[3]  = 16'h0010;
    w[6]  = 16'h003F;
    put_string(w, 10, 10, serial);
    put_string(w, 23, 4, "1.0");
    put_string(w, 27, 20, "FIFE-AHCI SATA DRIVE MODEL");
    w[47]  = 16'h8010;
    w[49]  = 16'h0F00;  // LBA, DMA, IORDY
    w[50]  = 16'h4000;
    w[53]  = 16'h0006;
    w[60]  = cap28[15:0];
    w[61]  = cap28[31:16];
    w[63]  = 16'h0007;
    w[64]  = 16'h0003;
    w[65]  = 16'd120;
    w[66]  = 16'd120;
    w[67]  = 16'd120;
    w[68]  = 16'd120;
    w[75]  = 16'(ncq_max_tags - 1);  // queue depth
    w[76]  = 16'h010E;  // NCQ, Gen1, Gen2, Gen3
    w[80]  = 16'h01F0;
    w[83]  = 16'h7400;  // 48-bit address, FLUSH CACHE (EXT)
    w[84]  = 16'h4000;
    w[86]  = 16'h3400;
    w[87]  = 16'h4000;
    w[88]  = 16'h407F;  // UDMA 0-6 supported, mode 6 selected
    w[100] = media.capacity[15:0];
    w[101] = media.capacity[31:16];
    w[102] = media.capacity[47:32];
    w[103] = media.capacity[63:48];
    w[106] = 16'h4000;
    return words_to_dw(w);
  endfunction

  task automatic read_log(h2d_fis_t h);
    bit [15:0] w[256];
    if (h.lba[7:0] != 8'h10 || h.count != 1) begin
      send_d2h(ATA_STS_GOOD | ATA_STS_ERR, ATA_ERR_ABRT, 1'b1, h.pmp);
      return;
    end
    foreach (w[i]) w[i] = 16'h0000;
    if (ncq_err_state && !ncq_err_nq) begin
      w[0] = {8'h00, 3'b000, ncq_err_tag};
      w[1] = {ncq_err_entry.fail_error, ncq_err_entry.fail_status};
      w[2] = ncq_err_entry.lba[15:0];
      w[3] = {8'h40, ncq_err_entry.lba[23:16]};
      w[4] = ncq_err_entry.lba[39:24];
      w[5] = {8'h00, ncq_err_entry.lba[47:40]};
      w[6] = 16'(ncq_err_entry.sectors);
    end else begin
      w[0] = 16'h0080;  // NQ: no queued-command error to report
    end
    ncq_err_state = 1'b0;
    ncq_err_nq = 1'b0;
    pio_in(words_to_dw(w, 1'b0), h.pmp);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Queued commands (READ / WRITE FPDMA QUEUED; Serial ATA 3.x, First-party DMA queued command
  // protocol): the tag is Count bits 7:3, the sector count is in Features. Each command is
  // released at once by a D2H Register FIS (BSY = DRQ = 0); its data moves in DMA Setup rounds
  // (buffer offset = bytes moved so far, transfer count = the round), rounds of different tags
  // interleave in the order of ncq_order; completions leave in SDB FISes.
  // -----------------------------------------------------------------------------------------------
  task automatic ncq_queue(h2d_fis_t h);
    int unsigned tag;
    tag = int'(h.count[7:3]);
    ncq_cmds++;
    rx_cmd_log.push_back(tag);
    if (ncq_err_state) begin
      drv_err("queued command before the NCQ error log was read");
    end
    if (ncq_active[tag]) begin
      drv_err($sformatf("queued command with tag %0d already outstanding", tag));
    end
    if (tag >= ncq_max_tags) drv_err($sformatf("tag %0d above the queue depth", tag));
    ncq[tag].write = (h.command == ATA_WRITE_FPDMA);
    ncq[tag].lba = h.lba;
    ncq[tag].sectors = (h.features == 0) ? 65536 : int'(h.features);
    ncq[tag].done_dw = 0;
    ncq[tag].pmp = h.pmp;
    ncq[tag].fail = err_next_cmd || ncq_fail_tags[tag];
    ncq[tag].fail_status = err_status;
    ncq[tag].fail_error = err_error;
    err_next_cmd = 1'b0;
    ncq_fail_tags[tag] = 1'b0;
    wait_slots(resp_delay);
    if (abort_cmd) return;
    if (ncq_rel_hold) begin
      ncq_rel_waiting = 1'b1;
      while (ncq_rel_hold && !abort_cmd) tick();
      ncq_rel_waiting = 1'b0;
      if (abort_cmd) return;
    end
    // Release: BSY and DRQ clear, the command stays outstanding in SActive.
    send_d2h(ATA_STS_DRDY | ATA_STS_DSC, 8'h00, ncq_release_irq, h.pmp);
    if (abort_cmd) return;
    ncq_active[tag] = 1'b1;
    ncq_arrival.push_back(tag);
    if ($countones(ncq_active) > ncq_peak) ncq_peak = $countones(ncq_active);
  endtask

  // Index in ncq_arrival of the next tag to serve. Elevator: the lowest LBA at or above the
  // head position, else the lowest LBA (one sweep upwards, then back to the start).
  longint unsigned ncq_head = 0;

  function automatic int unsigned ncq_pick();
    int unsigned n;
    int unsigned k;
    longint unsigned best;
    longint unsigned lo;
    int unsigned k_lo;
    n = ncq_arrival.size();
    k = 0;
    case (ncq_order)
      1: k = n - 1;
      2: begin
        rng = rng_next(rng);
        k   = rng % n;
      end
      3: begin
        best = '1;
        lo = '1;
        k_lo = 0;
        k = n;
        foreach (ncq_arrival[i]) begin
          longint unsigned a;
          a = 64'(ncq[ncq_arrival[i]].lba) + 64'(ncq[ncq_arrival[i]].done_dw / SECTOR_DW);
          if (a >= ncq_head && a < best) begin
            best = a;
            k = i;
          end
          if (a < lo) begin
            lo   = a;
            k_lo = i;
          end
        end
        if (k == n) k = k_lo;
      end
      default: k = 0;
    endcase
    return k;
  endfunction

  // Payload dwords of the next DMA Setup round of a command with left_dw dwords to move.
  function automatic int unsigned ncq_round_dw(int unsigned left_dw, int unsigned max_dw);
    int unsigned r;
    r = left_dw;
    if (ncq_round_rand >= 4) begin
      rng = rng_next(rng);
      r   = 1 + rng % (ncq_round_rand / 4);
    end else if (ncq_round_bytes >= 4) begin
      r = ncq_round_bytes / 4;
    end else if (ncq_interleave) begin
      r = max_dw;
    end
    if (r > left_dw) r = left_dw;
    return r;
  endfunction

  task automatic ncq_service();
    int unsigned k;
    int unsigned tag;
    int unsigned total;
    int unsigned chunk;
    int unsigned max_dw;
    int unsigned got;
    bit auto_act;
    bit ok;
    dsetup_rec_t rec;
    if (ncq_gather > 0) begin
      wait_slots(ncq_gather);
      if (abort_cmd || cmd_q.size() > 0) return;
    end
    if (ncq_arrival.size() == 0) return;
    k   = ncq_pick();
    tag = ncq_arrival[k];
    ncq_arrival.delete(k);
    total = ncq[tag].sectors * SECTOR_DW;
    if (ncq[tag].fail) begin
      ncq_fail(5'(tag), ncq[tag].fail_status, ncq[tag].fail_error);
      return;
    end
    max_dw = data_fis_bytes / 4;
    if (max_dw == 0 || max_dw > FIS_DATA_MAX_DW) max_dw = FIS_DATA_MAX_DW;
    chunk = ncq_round_dw(total - ncq[tag].done_dw, max_dw);
    auto_act = ncq[tag].write && ncq_auto_activate;
    send_status(build_dma_setup(
                ncq[tag].pmp,
                !ncq[tag].write,
                ncq_dsetup_irq,
                auto_act,
                {
                  59'd0, 5'(tag)
                },
                ncq[tag].done_dw * 4,
                chunk * 4
                ));
    if (abort_cmd) return;
    if (!last_tx_ok) begin
      ncq_fail(5'(tag), ATA_STS_DRDY | ATA_STS_ERR, ATA_ERR_ICRC | ATA_ERR_ABRT);
      return;
    end
    rec.tag = tag;
    rec.offset = ncq[tag].done_dw * 4;
    rec.count = chunk * 4;
    rec.write = ncq[tag].write;
    rec.auto_act = auto_act;
    dsetup_log.push_back(rec);
    if (ncq[tag].write) begin
      receive_payload(ncq[tag].lba, ncq[tag].done_dw, chunk, ncq[tag].pmp, auto_act, got);
      if (abort_cmd) return;
      ok = (got == chunk);
    end else begin
      send_payload(ncq[tag].lba, ncq[tag].done_dw, chunk, ncq[tag].pmp, ok);
      if (abort_cmd) return;
    end
    if (!ok) begin
      ncq_fail(5'(tag), ATA_STS_DRDY | ATA_STS_ERR, ATA_ERR_ICRC | ATA_ERR_ABRT);
      return;
    end
    ncq[tag].done_dw += chunk;
    ncq_head = 64'(ncq[tag].lba) + 64'(ncq[tag].done_dw / SECTOR_DW);
    if (ncq[tag].done_dw < total) begin
      ncq_arrival.push_back(tag);
      return;
    end
    ncq_active[tag]  = 1'b0;
    sdb_pending[tag] = 1'b1;
    ncq_done++;
    ncq_done_log.push_back(tag);
    if ($countones(sdb_pending) >= ncq_sdb_batch || ncq_active == '0) begin
      send_sdb(ATA_STS_DRDY | ATA_STS_DSC, 8'h00, sdb_pending, ncq[tag].pmp, ncq_sdb_irq);
      sdb_pending = '0;
    end
  endtask

  // Set Device Bits: SActive bits of the completed tags; N bit while ncq_sdb_notify_next.
  task automatic send_sdb(bit [7:0] status, bit [7:0] error, bit [31:0] sactive, bit [3:0] pmp,
                          bit irq);
    bit n;
    n = 1'b0;
    if (ncq_sdb_notify_next > 0) begin
      ncq_sdb_notify_next--;
      n = 1'b1;
    end
    if (ncq_sdb_hold) begin
      ncq_sdb_waiting = 1'b1;
      while (ncq_sdb_hold && !abort_cmd) tick();
      ncq_sdb_waiting = 1'b0;
      if (abort_cmd) return;
    end
    sdb_count++;
    sdb_log.push_back(sactive);
    send_status(build_sdb(pmp, irq, n, status, error, sactive));
  endtask

  // Queued-command error: report the completions gathered so far with ERR set; every other
  // outstanding command is aborted until the host reads the NCQ error log.
  task automatic ncq_fail(bit [4:0] tag, bit [7:0] status, bit [7:0] error);
    ncq_err_state = 1'b1;
    ncq_err_nq = 1'b0;
    ncq_err_tag = tag;
    ncq_err_entry = ncq[tag];
    ncq_err_entry.fail_status = status;
    ncq_err_entry.fail_error = error;
    ncq_active = '0;
    ncq_arrival.delete();
    send_sdb(status, error, sdb_pending, ncq[tag].pmp, 1'b1);
    sdb_pending = '0;
  endtask

  // A non-queued command while queued commands are outstanding: aborted with ERR and ABRT in a
  // D2H Register FIS, and every queued command with it (the NCQ error log then reads NQ).
  task automatic nonq_reject(h2d_fis_t h);
    nonq_rejects++;
    if (nonq_reject_err) begin
      drv_err($sformatf("non-queued command %02h while queued commands are outstanding", h.command
              ));
    end
    ncq_err_state = 1'b1;
    ncq_err_nq = 1'b1;
    ncq_active = '0;
    ncq_arrival.delete();
    sdb_pending = '0;
    wait_slots(resp_delay);
    if (abort_cmd) return;
    send_d2h(ATA_STS_DRDY | ATA_STS_DSC | ATA_STS_ERR, ATA_ERR_ABRT, 1'b1, h.pmp, h.lba);
  endtask

  // -----------------------------------------------------------------------------------------------
  // PIO data out (WRITE SECTORS, WRITE MULTIPLE and their EXT forms; Serial ATA 3.x, PIO
  // data-out protocol): per DRQ block of blk sectors a PIO Setup (D = 0; I = 1 except for the
  // first block; status DRQ; E_Status BSY while the device takes the data), one host Data FIS
  // of the block; after the last block a D2H Register FIS with the ending status and I = 1.
  // -----------------------------------------------------------------------------------------------
  task automatic pio_out(h2d_fis_t h, int unsigned blk);
    bit ext;
    int unsigned sectors;
    bit [47:0] lba;
    int unsigned done_s;
    int unsigned n;
    int unsigned got;
    ext = (h.command == ATA_WRITE_SECTORS_EXT || h.command == ATA_WRITE_MULTIPLE_EXT);
    if (ext) begin
      sectors = (h.count == 0) ? 65536 : int'(h.count);
      lba = h.lba;
    end else begin
      sectors = (h.count[7:0] == 0) ? 256 : int'(h.count[7:0]);
      lba = {20'd0, h.device[3:0], h.lba[23:0]};
    end
    if (blk == 0 || blk > FIS_DATA_MAX_DW / SECTOR_DW) blk = FIS_DATA_MAX_DW / SECTOR_DW;
    done_s = 0;
    while (done_s < sectors) begin
      n = sectors - done_s;
      if (n > blk) n = blk;
      send_status(build_pio_setup(
                  h.pmp,
                  1'b0,
                  done_s != 0,
                  ATA_STS_DRDY | ATA_STS_DSC | ATA_STS_DRQ,
                  8'h00,
                  ATA_STS_BSY | ATA_STS_DRDY | ATA_STS_DSC,
                  16'(n * SECTOR_BYTES)
                  ));
      if (abort_cmd) return;
      if (!last_tx_ok) begin
        drv_err("PIO Setup FIS not accepted by the host");
        return;
      end
      receive_payload(lba, done_s * SECTOR_DW, n * SECTOR_DW, h.pmp, 1'b1, got);
      if (abort_cmd || got != n * SECTOR_DW) return;
      pio_out_blocks++;
      done_s += n;
    end
    send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, h.pmp);
  endtask

  // -----------------------------------------------------------------------------------------------
  // ATAPI (signature EB14h): PACKET (A0h). The device asks for the command packet with a PIO
  // Setup (D = 0, 12 bytes, E_Status BSY), takes it in one host Data FIS, then runs READ(10)
  // (logical blocks of atapi_block_bytes from the media at block * atapi_block_bytes / 512):
  // Features bit 0 = 1 (DMA): Data FISes; else PIO: per Data FIS a PIO Setup (D = 1, I = 1,
  // at most the byte count limit of LBA mid/high, E_Status BSY). The status phase is a D2H
  // Register FIS: status 0x50, I = 1, count (interrupt reason) 03h. Other packets end with
  // ERR and ABRT.
  // -----------------------------------------------------------------------------------------------
  task automatic atapi_packet(h2d_fis_t h);
    dw_q_t d;
    int unsigned waited;
    bit [31:0] blba;
    int unsigned blocks;
    int unsigned total_dw;
    int unsigned pos;
    int unsigned n;
    int unsigned lim_dw;
    bit [47:0] mlba;
    bit ok;
    atapi_cmds++;
    send_status(build_pio_setup(
                h.pmp,
                1'b0,
                1'b0,
                ATA_STS_DRDY | ATA_STS_DSC | ATA_STS_DRQ,
                8'h00,
                ATA_STS_BSY | ATA_STS_DRDY | ATA_STS_DSC,
                16'(ATAPI_CDB_BYTES)
                ));
    if (abort_cmd || !last_tx_ok) return;
    waited = 0;
    while (data_q.size() == 0 && !abort_cmd) begin
      tick();
      waited++;
      if (waited > data_timeout) begin
        drv_err("timeout waiting for the ATAPI command packet");
        return;
      end
    end
    if (abort_cmd) return;
    d = data_q.pop_front();
    if (d.size() != 1 + ATAPI_CDB_BYTES / 4) begin
      drv_err($sformatf("ATAPI packet Data FIS of %0d dwords", d.size()));
      return;
    end
    for (int unsigned k = 0; k < 16; k++) begin
      bit [31:0] w;
      w = (k < ATAPI_CDB_BYTES) ? d[1+k/4] : 32'h0;
      atapi_last_cdb[k] = w[8*(k%4)+:8];
    end
    if (atapi_last_cdb[0] != SCSI_READ10 || atapi_block_bytes % SECTOR_BYTES != 0) begin
      send_d2h(ATA_STS_GOOD | ATA_STS_ERR, ATA_ERR_ABRT, 1'b1, h.pmp, '0, 16'(ATAPI_IREASON_DONE));
      return;
    end
    blba = {atapi_last_cdb[2], atapi_last_cdb[3], atapi_last_cdb[4], atapi_last_cdb[5]};
    blocks = int'({atapi_last_cdb[7], atapi_last_cdb[8]});
    mlba = 48'(64'(blba) * 64'(atapi_block_bytes / SECTOR_BYTES));
    total_dw = blocks * atapi_block_bytes / 4;
    if (h.features[0]) begin
      send_payload(mlba, 0, total_dw, h.pmp, ok);
      if (abort_cmd) return;
    end else begin
      lim_dw = int'(h.lba[23:8]) / 4;
      if (lim_dw == 0 || lim_dw > FIS_DATA_MAX_DW) lim_dw = FIS_DATA_MAX_DW;
      pos = 0;
      ok  = 1'b1;
      while (pos < total_dw && ok) begin
        n = total_dw - pos;
        if (n > lim_dw) n = lim_dw;
        send_status(build_pio_setup(
                    h.pmp,
                    1'b1,
                    1'b1,
                    ATA_STS_DRDY | ATA_STS_DSC | ATA_STS_DRQ,
                    8'h00,
                    ATA_STS_BSY | ATA_STS_DRDY | ATA_STS_DSC,
                    16'(n * 4)
                    ));
        if (abort_cmd) return;
        ok = last_tx_ok;
        if (ok) send_payload(mlba, pos, n, h.pmp, ok);
        if (abort_cmd) return;
        pos += n;
      end
    end
    if (!ok) begin
      send_d2h(ATA_STS_GOOD | ATA_STS_ERR, ATA_ERR_ICRC | ATA_ERR_ABRT, 1'b1, h.pmp, '0,
               16'(ATAPI_IREASON_DONE));
      return;
    end
    send_d2h(ATA_STS_GOOD, 8'h00, 1'b1, h.pmp, '0, 16'(ATAPI_IREASON_DONE));
  endtask

  /* verilator lint_on PROCASSINIT */
  /* verilator lint_on BLKSEQ */

endmodule
