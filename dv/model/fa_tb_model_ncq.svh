// Queued-command, PIO data-out, ATAPI and FIS-stream part of the reference model (included in
// the body of class fa_tb_model). Written from Serial ATA AHCI 1.3.1 (section 3.3: PxSACT,
// PxCI, PxIS, PxTFD, PxSNTF; section 4.2.1: received-FIS region; section 5.3: the HBA state
// machine's register, Set Device Bits, DMA Setup and PIO Setup handling; section 9.3: native
// command queuing) and Serial ATA 3.x (FIS layouts, FPDMA QUEUED protocol), not from the RTL.
//
// The drive is the stimulus: every non-data FIS the host accepted (R_OKp) is handed to
// apply_fis() in the order the drive sent it, together with the commands the drive received
// (cmd_seen()); from them the model predicts what the HBA does:
// - D2H Register (0x34): posted at 0x40; PxTFD = {error, status}; ERR: PxIS.TFES and the port
//   is in error (no further completions until the port is stopped); else I: PxIS.DHRS, and
//   BSY = DRQ = 0 releases the oldest command the drive received: PxCI clears for it (a queued
//   command stays in PxSACT; a non-queued one is complete).
// - Set Device Bits (0xA1): posted at 0x58; PxTFD status bits 6:4 and 2:0 and the error from
//   the FIS, bits 7 and 3 kept; PxSACT clears the SActive bits of the FIS (not in error);
//   ERR: PxIS.TFES, the port is in error; else I: PxIS.SDBS; N: PxSNTF bit PMP.
// - DMA Setup (0x41): posted at 0x00; I: PxIS.DSS.
// - PIO Setup (0x5F): posted at 0x20; PxTFD = {error, status}, then E_Status after the data;
//   I and no ERR: PxIS.PSS; E_Status with BSY = DRQ = 0: the non-queued command completes.
// Data effects (memory, media) come from the commands themselves (predict_data()).
bit [31:0] exp_sact[FA_TB_MAX_PORTS];
bit [31:0] exp_sntf[FA_TB_MAX_PORTS];
bit port_err[FA_TB_MAX_PORTS];
// Commands the drive received and has not released yet, oldest first (tag or FA_TB_CMD_NONQ).
int unsigned rx_cmds[FA_TB_MAX_PORTS][$];
// Non-queued slots in issue order (they reach the device in that order: each waits for the
// ones issued before it).
int unsigned nonq_slots[FA_TB_MAX_PORTS][$];
// Counts of what apply_fis() saw, read by tests and coverage.
int unsigned n_sdb[FA_TB_MAX_PORTS];
int unsigned n_dsetup[FA_TB_MAX_PORTS];

function void ncq_reset(int unsigned p);
  exp_sact[p] = 0;
  exp_sntf[p] = 0;
  port_err[p] = 1'b0;
  rx_cmds[p].delete();
  nonq_slots[p].delete();
  n_sdb[p] = 0;
  n_dsetup[p] = 0;
endfunction

// Software issued c: queued commands set PxSACT before PxCI (AHCI 1.3.1, section 9.3.1).
function void predict_issue_any(fa_tb_cmd c, bit queued);
  predict_issue(c);
  if (queued) exp_sact[c.port] |= 32'(1) << c.slot;
  else nonq_slots[c.port].push_back(c.slot);
endfunction

function void cmd_seen(int unsigned p, int unsigned tag_or_nonq);
  rx_cmds[p].push_back(tag_or_nonq);
endfunction

function void release_oldest(int unsigned p);
  int unsigned t;
  if (rx_cmds[p].size() == 0) return;
  t = rx_cmds[p].pop_front();
  if (t != FA_TB_CMD_NONQ) exp_ci[p] &= ~(32'(1) << t);
  else if (nonq_slots[p].size() > 0) exp_ci[p] &= ~(32'(1) << nonq_slots[p].pop_front());
endfunction

// The port was stopped (PxCMD.ST cleared, CR read 0): PxCI and PxSACT read 0, the error state
// and the commands in flight are gone.
function void predict_stop_queued(int unsigned p);
  predict_stop(p);
  exp_sact[p] = 0;
  port_err[p] = 1'b0;
  rx_cmds[p].delete();
  nonq_slots[p].delete();
endfunction

function void apply_fis(int unsigned p, const ref bit [31:0] dw[$]);
  bit [31:0] q[$];
  bit [7:0] sts;
  bit [7:0] err;
  bit [7:0] est;
  bit i;
  i = dw[0][14];
  foreach (dw[k]) q.push_back(dw[k]);
  case (dw[0][7:0])
    FA_TB_FIS_D2H: begin
      fis_put(p, FA_TB_RFIS_D2H_OFS, q);
      sts = dw[0][23:16];
      err = dw[0][31:24];
      exp_tfd[p] = {16'h0000, err, sts};
      if (sts[0]) begin
        exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
        port_err[p] = 1'b1;
      end else begin
        if (i) exp_is[p] |= 32'(1) << FA_TB_PXIS_DHRS;
        if (!port_err[p] && !sts[7] && !sts[3]) release_oldest(p);
      end
    end
    FA_TB_FIS_SDB: begin
      fis_put(p, FA_TB_RFIS_SDB_OFS, q);
      n_sdb[p]++;
      sts = {exp_tfd[p][7], dw[0][22:20], exp_tfd[p][3], dw[0][18:16]};
      err = dw[0][31:24];
      exp_tfd[p] = {16'h0000, err, sts};
      if (!port_err[p]) exp_sact[p] &= ~dw[1];
      if (sts[0]) begin
        exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
        port_err[p] = 1'b1;
      end else if (i) begin
        exp_is[p] |= 32'(1) << FA_TB_PXIS_SDBS;
      end
      if (dw[0][15]) exp_sntf[p] |= 32'(1) << dw[0][11:8];
    end
    FA_TB_FIS_DMA_SETUP: begin
      fis_put(p, FA_TB_RFIS_DSFIS_OFS, q);
      n_dsetup[p]++;
      if (i) exp_is[p] |= 32'(1) << FA_TB_PXIS_DSS;
    end
    FA_TB_FIS_PIO_SETUP: begin
      fis_put(p, FA_TB_RFIS_PIO_OFS, q);
      sts = dw[0][23:16];
      err = dw[0][31:24];
      est = dw[3][31:24];
      if (sts[0]) begin
        exp_tfd[p] = {16'h0000, err, sts};
        exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
        port_err[p] = 1'b1;
      end else begin
        if (i) exp_is[p] |= 32'(1) << FA_TB_PXIS_PSS;
        // The data phase follows; at its end PxTFD.STS takes E_Status.
        exp_tfd[p] = {16'h0000, err, est};
        if (est[0]) begin
          exp_is[p] |= 32'(1) << FA_TB_PXIS_TFES;
          port_err[p] = 1'b1;
        end else if (!port_err[p] && !est[7] && !est[3]) begin
          release_oldest(p);
        end
      end
    end
    FA_TB_FIS_DMA_ACT: ;
    default: predict_ufis(p, q);
  endcase
endfunction

// Data effects of a command that moved all its bytes: a read's stream in the PRD ranges (media
// order), a write's host bytes on the media; ident: the bytes of a PIO data-in command when
// they do not come from the media (IDENTIFY, READ LOG EXT). PxIS.DPS when a PRD entry with
// the I bit was fully transferred. PRDBC: prdbc_exp = 1 (non-queued commands) predicts the
// byte count in header dword 1; a queued command's PRDBC is not written back (doc/xport.rst,
// DMA Setup) and keeps the 0 software wrote.
function void predict_data(fa_tb_cmd c, bit prdbc_exp, const ref bit [7:0] ident[$]);
  bit [7:0] q[$];
  bit [31:0] v;
  int unsigned p;
  p = c.port;
  if (ident.size() != 0) begin
    scatter(c, ident);
  end else if (c.is_write) begin
    gather(c, q);
    for (int unsigned k = 0; k < q.size() / 4; k++) begin
      v = {q[4*k+3], q[4*k+2], q[4*k+1], q[4*k]};
      media_exp[p][media_key(c.lba, 0)+k] = v;
    end
  end else begin
    for (int unsigned k = 0; k < c.xfer_bytes / 4; k++) begin
      v = media_exp[p][media_key(c.lba, 0)+k];
      for (int b = 0; b < 4; b++) q.push_back(v[8*b+:8]);
    end
    scatter(c, q);
  end
  if (c.irq_prd_done()) exp_is[p] |= 32'(1) << FA_TB_PXIS_DPS;
  if (prdbc_exp) hdr_exp[p][c.slot][1] = c.xfer_bytes;
endfunction

// Scheduler order (doc/cmd.rst, Scheduler; doc/xport.rst, command transmission) of a set of
// slots that all become eligible at once and stay eligible until picked: at every pick the
// highest effective class wins (class of PxSCLS0/1, 3 when promoted), the oldest first within
// a class; every slot passed over in a pick is promoted when it had been passed over at least
// thresh times before, else counts one more pass (thresh = 0: no aging). age_order: the slots
// oldest first. order: the predicted pick order; promoted: whether each pick was promoted.
function void predict_sched(const ref int unsigned age_order[$], input bit [1:0] cls[32],
                            input int unsigned thresh, output int unsigned order[$],
                            output bit promoted[$]);
  int unsigned rem[$];
  int unsigned cnt[32];
  bit prom[32];
  int best;
  int unsigned best_c;
  int unsigned ec;
  order.delete();
  promoted.delete();
  rem = age_order;
  foreach (cnt[i]) begin
    cnt[i]  = 0;
    prom[i] = 1'b0;
  end
  while (rem.size() > 0) begin
    best   = -1;
    best_c = 0;
    foreach (rem[i]) begin
      ec = prom[rem[i]] ? 3 : int'(cls[rem[i]]);
      if (best < 0 || ec > best_c) begin
        best   = i;
        best_c = ec;
      end
    end
    order.push_back(rem[best]);
    promoted.push_back(prom[rem[best]]);
    rem.delete(best);
    if (thresh != 0) begin
      foreach (rem[i]) begin
        if (cnt[rem[i]] >= thresh) prom[rem[i]] = 1'b1;
        else cnt[rem[i]]++;
      end
    end
  end
endfunction
