// Functional coverage of the queued-command tests (doc/testplan.rst, NCQ cover points): queued
// commands outstanding per batch, reorder distance (completion position against arrival
// position at the drive), DMA Setup buffer offset zero or not and auto-activate per direction,
// SActive bits per SDB, the SDB / register-write collision offset in core cycles, and the
// class and promotion of every slot the scheduler picked. Read the results from the Verilator
// coverage file (--coverage-user), not through get_coverage().
class fa_tb_cov_ncq;
  int unsigned n_tags;
  int unsigned reorder;
  bit ofs_nonzero;
  bit ofs_prd_unaligned;
  bit ds_write;
  bit ds_auto;
  int unsigned sdb_bits;
  int coll_ofs;
  int unsigned coll_kind;  // 0: SDB / PxSACT write, 1: SDB / PxCI write, 2: release / PxCI
  int unsigned pick_class;
  bit pick_promoted;

  covergroup cg_batch;
    cp_tags: coverpoint n_tags {
      bins t1 = {1}; bins t2_7 = {[2 : 7]}; bins t8 = {8}; bins t9_31 = {[9 : 31]}; bins t32 = {32};
    }
  endgroup

  covergroup cg_reorder;
    cp_dist: coverpoint reorder {
      bins in_order = {0};
      bins d1_3 = {[1 : 3]};
      bins d4_15 = {[4 : 15]};
      bins d16_up = {[16 : 31]};
    }
  endgroup

  covergroup cg_dsetup;
    cp_ofs: coverpoint ofs_nonzero {bins zero = {0}; bins nonzero = {1};}
    cp_ofs_odd: coverpoint ofs_prd_unaligned iff (ofs_nonzero) {
      bins sector = {0}; bins other = {1};
    }
    cp_dir: coverpoint ds_write {bins read = {0}; bins write = {1};}
    cp_auto: coverpoint ds_auto iff (ds_write) {bins dma_activate = {0}; bins auto_activate = {1};}
    x_dir_ofs: cross cp_dir, cp_ofs;
  endgroup

  covergroup cg_sdb;
    cp_bits: coverpoint sdb_bits {
      bins none = {0}; bins one = {1}; bins b2_4 = {[2 : 4]}; bins b5_up = {[5 : 32]};
    }
  endgroup

  covergroup cg_collision;
    cp_ofs: coverpoint coll_ofs {
      bins early[] = {[-4 : -1]}; bins same = {0}; bins late[] = {[1 : 4]};
    }
    cp_kind: coverpoint coll_kind {bins sdb_sact = {0}; bins sdb_ci = {1}; bins rel_ci = {2};}
    x_kind_ofs: cross cp_kind, cp_ofs;
  endgroup

  covergroup cg_pick;
    cp_class: coverpoint pick_class {bins c[] = {[0 : 3]};}
    cp_prom: coverpoint pick_promoted {bins native = {0}; bins promoted = {1};}
    x_class_prom: cross cp_class, cp_prom;
  endgroup

  function new();
    cg_batch = new();
    cg_reorder = new();
    cg_dsetup = new();
    cg_sdb = new();
    cg_collision = new();
    cg_pick = new();
  endfunction

  // A batch: its queued commands, the drive's arrival and completion orders, SDBs and DMA
  // Setup rounds.
  function void sample_batch(fa_tb_qcmd cmds[$], int unsigned rx_order[$],
                             int unsigned done_order[$], bit [31:0] sdbs[$], fa_tb_dsetup_t ds[$]);
    int unsigned rx_q[$];
    n_tags = 0;
    foreach (cmds[i]) if (cmds[i].queued()) n_tags++;
    if (n_tags > 0) cg_batch.sample();
    foreach (rx_order[i]) if (rx_order[i] < 32) rx_q.push_back(rx_order[i]);
    foreach (done_order[i]) begin
      foreach (rx_q[j]) begin
        if (rx_q[j] == done_order[i]) begin
          reorder = (i > j) ? i - j : j - i;
          if (reorder > 31) reorder = 31;
          cg_reorder.sample();
          break;
        end
      end
    end
    foreach (sdbs[i]) begin
      sdb_bits = $countones(sdbs[i]);
      cg_sdb.sample();
    end
    foreach (ds[i]) begin
      ofs_nonzero = ds[i].offset != 0;
      ofs_prd_unaligned = (ds[i].offset % 512) != 0;
      ds_write = ds[i].write;
      ds_auto = ds[i].auto_act;
      cg_dsetup.sample();
    end
  endfunction

  function void sample_collision(int ofs, int unsigned kind);
    coll_ofs  = ofs;
    coll_kind = kind;
    cg_collision.sample();
  endfunction

  function void sample_pick(int unsigned cls, bit promoted);
    pick_class = cls;
    pick_promoted = promoted;
    cg_pick.sample();
  endfunction
endclass
