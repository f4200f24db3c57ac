// elb_cov_dfi: functional coverage of the DRAM command stream as decoded from DFI by
// elb_tb_dfi_mon: each command against the state of its bank (idle or active), the legal bank
// state transitions, pairs of consecutive commands with their relation (same bank, same bank
// group, other bank group of the same rank, other rank), per rank and bank group the pair of
// its previous and next command, and per rank every ordered pair of back-to-back commands among
// ACT, PRE (PRE or PREA), RD, RDA, WR, WRA, REF, ZQCS and MRS. Plain crosses only; the bins are those of the largest shipped
// configuration (ranks 1, bank groups 2 and 3 are hit by vision_main only).
class elb_cov_dfi;
  int unsigned cmd;
  int unsigned bank_open;
  int unsigned prev_cmd;
  int unsigned rel;
  int unsigned trans;
  int unsigned rank;
  int unsigned bg;

  // Bank state transitions: from-state * 16 + command, to-state implied by the DDR4 rules.
  localparam int unsigned IDLE = 0;
  localparam int unsigned ACTIVE = 16;

  // Command codes (elb_pkg::elb_cmd_e values)
  covergroup cg_cmd;
    cp_cmd: coverpoint cmd {
      bins act = {1};
      bins pre = {2};
      bins prea = {3};
      bins rd = {4};
      bins rda = {5};
      bins wr = {6};
      bins wra = {7};
      bins ref_ = {8};
      bins mrs = {9};
      bins zqcl = {10};
      bins zqcs = {11};
    }
    cp_state: coverpoint bank_open {bins idle = {0}; bins active = {1};}
    x_cmd_state: cross cp_cmd, cp_state;
  endgroup

  covergroup cg_pair;
    cp_prev: coverpoint prev_cmd {
      bins act = {1}; bins pre = {2}; bins rd = {4, 5}; bins wr = {6, 7};
    }
    cp_cur: coverpoint cmd {bins act = {1}; bins pre = {2}; bins rd = {4, 5}; bins wr = {6, 7};}
    cp_rel: coverpoint rel {
      bins same_bank = {0}; bins same_bg = {1}; bins other_bg = {2}; bins other_rank = {3};
    }
    x_pair: cross cp_prev, cp_cur, cp_rel;
  endgroup

  covergroup cg_trans;
    cp_trans: coverpoint trans {
      bins idle_act_active = {IDLE + 1};
      bins idle_pre_idle = {IDLE + 2};
      bins idle_prea_idle = {IDLE + 3};
      bins idle_ref_idle = {IDLE + 8};
      bins idle_mrs_idle = {IDLE + 9};
      bins active_pre_idle = {ACTIVE + 2};
      bins active_prea_idle = {ACTIVE + 3};
      bins active_rd_active = {ACTIVE + 4};
      bins active_rda_idle = {ACTIVE + 5};
      bins active_wr_active = {ACTIVE + 6};
      bins active_wra_idle = {ACTIVE + 7};
    }
  endgroup

  covergroup cg_pair_rbg;
    cp_prev: coverpoint prev_cmd {
      bins act = {1}; bins pre = {2}; bins rd = {4, 5}; bins wr = {6, 7};
    }
    cp_cur: coverpoint cmd {bins act = {1}; bins pre = {2}; bins rd = {4, 5}; bins wr = {6, 7};}
    cp_rank: coverpoint rank {bins r[] = {[0 : 1]};}
    cp_bg: coverpoint bg {bins g[] = {[0 : 3]};}
    x_pair_rank_bg: cross cp_prev, cp_cur, cp_rank, cp_bg;
  endgroup

  // Back-to-back commands of one rank (the next command to the same rank after the previous one).
  covergroup cg_pair_rank;
    cp_prev: coverpoint prev_cmd {
      bins act = {1};
      bins pre = {2, 3};
      bins rd = {4};
      bins rda = {5};
      bins wr = {6};
      bins wra = {7};
      bins ref_ = {8};
      bins mrs = {9};
      bins zqcs = {11};
    }
    cp_cur: coverpoint cmd {
      bins act = {1};
      bins pre = {2, 3};
      bins rd = {4};
      bins rda = {5};
      bins wr = {6};
      bins wra = {7};
      bins ref_ = {8};
      bins mrs = {9};
      bins zqcs = {11};
    }
    x_pair_rank: cross cp_prev, cp_cur;
  endgroup

  function new();
    cg_pair_rank = new;
    cg_cmd = new;
    cg_pair = new;
    cg_trans = new;
    cg_pair_rbg = new;
  endfunction

  // A command to a bank in state open (bank commands only; PREA and REF per bank of the rank).
  function void sample_trans(int unsigned c, bit open);
    trans = (open ? ACTIVE : IDLE) + c;
    cg_trans.sample();
  endfunction

  function void sample_pair_rbg(int unsigned p, int unsigned c, int unsigned r, int unsigned g);
    prev_cmd = p;
    cmd = c;
    rank = r;
    bg = g;
    cg_pair_rbg.sample();
  endfunction

  function void sample_pair_rank(int unsigned p, int unsigned c);
    prev_cmd = p;
    cmd = c;
    cg_pair_rank.sample();
  endfunction

  function void sample_cmd(int unsigned c, bit open);
    cmd = c;
    bank_open = open;
    cg_cmd.sample();
  endfunction

  function void sample_pair(int unsigned p, int unsigned c, int unsigned r);
    prev_cmd = p;
    cmd = c;
    rel = r;
    cg_pair.sample();
  endfunction
endclass
