package ipr_tb_pkg;

  // failures seen by the testbench and the bound checkers
  int errors = 0;

  // reference model
  import "DPI-C" function int ipr_desc_build(inout int unsigned desc[256], input int format,
                                             input int scs, input int lcode, input int wide,
                                             input int fdm_log2, input int smask,
                                             input int cookie);
  import "DPI-C" function int ipr_desc_set_time(inout int unsigned desc[256], input int sfn,
                                                input int subframe, input int nslot,
                                                input int l0, input int nt, input int ndur);
  import "DPI-C" function void ipr_desc_set_nco(inout int unsigned desc[256], input int nco);
  import "DPI-C" function int ipr_desc_set_k(inout int unsigned desc[256], input int k);
  import "DPI-C" function int ipr_desc_set_bin(inout int unsigned desc[256], input int fo,
                                               input int bin);
  import "DPI-C" function int ipr_desc_set_root(inout int unsigned desc[256], input int slot,
                                                input int u);
  import "DPI-C" function int ipr_desc_set_preamble(inout int unsigned desc[256], input int p,
                                                    input int root_slot, input int cv,
                                                    input int ncs, input int nalias,
                                                    input int alias0, input int alias1);
  import "DPI-C" function int ipr_desc_set_preambles(inout int unsigned desc[256], input int u0,
                                                     input int ncs, input int npre);
  import "DPI-C" function int ipr_desc_field(input int unsigned desc[256], input string name);
  import "DPI-C" function int ipr_occasion_times(input int unsigned desc[256],
                                                 input int timing_offset, output int lsym,
                                                 output int t_sym, output int cp_ext,
                                                 output int seq_start, output int last,
                                                 output int arm);
  import "DPI-C" function int ipr_time(input int sfn, input int fsample);
  import "DPI-C" function int ipr_time_diff(input int a, input int b);

  import "DPI-C" function void ipr_gen_reset(input int seed);
  import "DPI-C" function void ipr_gen_set_noise(input real noise_dbfs);
  import "DPI-C" function void ipr_gen_set_gain(input real gain_db);
  import "DPI-C" function int ipr_gen_add_ue(input int unsigned desc[256], input int fo,
                                             input int preamble, input real delay,
                                             input real power_dbfs, input real foff_hz,
                                             input int npaths, input int stream_mask);
  import "DPI-C" function int ipr_gen_set_path(input int ue, input int path, input real delay,
                                               input real gain_db);
  import "DPI-C" function int unsigned ipr_gen_sample(input int stream, input int sfn,
                                                      input int fsample);
  import "DPI-C" function int ipr_gen_clip_count();

  import "DPI-C" function void ipr_model_reset();
  import "DPI-C" function void ipr_model_set_active(input int timing_offset,
                                                    input int limit_short,
                                                    input int limit_long,
                                                    input int fabric_allow);
  import "DPI-C" function void ipr_model_time_jump();
  import "DPI-C" function void ipr_model_relabel(input int old_time, input int new_time);
  import "DPI-C" function int ipr_model_admit(input int unsigned desc[256], input int dindex,
                                              input int now_sfn, input int now_fsample,
                                              input int locked, output int seq_start,
                                              output int last, output int arm,
                                              output int bound);
  import "DPI-C" function int ipr_model_bound(input int unsigned desc[256]);
  import "DPI-C" function int ipr_model_run(input int unsigned desc[256], input int dindex,
                                            input int alpha, input int beta, input int mode,
                                            output int unsigned recs[1088]);
  import "DPI-C" function int ipr_model_run_gamma(input int unsigned desc[256], input int dindex,
                                                  input int alpha, input int beta,
                                                  input int gamma, input int mode,
                                                  output int unsigned recs[1088]);
  import "DPI-C" function int ipr_model_last_half();
  import "DPI-C" function int ipr_model_error_records(input int unsigned desc[256],
                                                      input int dindex, input int reason,
                                                      output int unsigned recs[1088]);

  import "DPI-C" function int unsigned ipr_rec_field(input int unsigned rec[136],
                                                     input string name);
  import "DPI-C" function int ipr_rec_cancelled(input int unsigned rec[136], input int p);

  typedef int unsigned desc_t[256];
  typedef int unsigned recs_t[1088];
  typedef int unsigned rec_t[136];

  // format codes of the model
  localparam int FMT_0 = 0;
  localparam int FMT_1 = 1;
  localparam int FMT_2 = 2;
  localparam int FMT_3 = 3;
  localparam int FMT_A1 = 4;
  localparam int FMT_A2 = 5;
  localparam int FMT_A3 = 6;
  localparam int FMT_B1 = 7;
  localparam int FMT_B2 = 8;
  localparam int FMT_B3 = 9;
  localparam int FMT_B4 = 10;
  localparam int FMT_C0 = 11;
  localparam int FMT_C2 = 12;

  localparam int SCS_1K25 = 0;
  localparam int SCS_5K = 1;
  localparam int SCS_15K = 2;
  localparam int SCS_30K = 3;
  localparam int L_139 = 0;
  localparam int L_571 = 1;
  localparam int L_839 = 2;
  localparam int L_1151 = 3;

  localparam int MODE_FIXED = 0;

  // record reasons
  localparam int R_ACCEPT = 0;
  localparam int R_INVALID = 1;
  localparam int R_REGION = 2;
  localparam int R_LATE = 3;
  localparam int R_ORDER = 4;
  localparam int R_BUDGET = 5;
  localparam int R_DROPPED = 6;
  localparam int R_STREAM = 7;
  localparam int R_TIMEJUMP = 8;

  // registers
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_INT_STATUS = 12'h00C;
  localparam bit [11:0] REG_INT_ENABLE = 12'h010;
  localparam bit [11:0] REG_DESC_BASE_LO = 12'h020;
  localparam bit [11:0] REG_DESC_BASE_HI = 12'h024;
  localparam bit [11:0] REG_DESC_SIZE = 12'h028;
  localparam bit [11:0] REG_DESC_PROD = 12'h02C;
  localparam bit [11:0] REG_DESC_CONS = 12'h030;
  localparam bit [11:0] REG_RPT_BASE_LO = 12'h040;
  localparam bit [11:0] REG_RPT_BASE_HI = 12'h044;
  localparam bit [11:0] REG_RPT_SIZE = 12'h048;
  localparam bit [11:0] REG_RPT_PROD = 12'h04C;
  localparam bit [11:0] REG_RPT_CONS = 12'h050;
  localparam bit [11:0] REG_ALPHA = 12'h060;
  localparam bit [11:0] REG_BETA = 12'h064;
  localparam bit [11:0] REG_LIMIT_SHORT = 12'h068;
  localparam bit [11:0] REG_LIMIT_LONG = 12'h06C;
  localparam bit [11:0] REG_TIMING_OFFSET = 12'h070;
  localparam bit [11:0] REG_FABRIC_ALLOW = 12'h074;
  localparam bit [11:0] REG_GAMMA = 12'h078;
  localparam bit [11:0] REG_ACT_BASE = 12'h080;
  localparam bit [11:0] REG_CNT_ACCEPT = 12'h0A0;
  localparam bit [11:0] REG_CNT_REJECT = 12'h0A4;
  localparam bit [11:0] REG_CNT_RECORD = 12'h0A8;
  localparam bit [11:0] REG_CNT_DROP = 12'h0AC;
  localparam bit [11:0] REG_CNT_WRITE_ERR = 12'h0B0;
  localparam bit [11:0] REG_CNT_SLIP = 12'h0B4;
  localparam bit [11:0] REG_CNT_TIMEJUMP = 12'h0B8;
  localparam bit [11:0] REG_CNT_STROBE_ERR = 12'h0BC;
  localparam bit [11:0] REG_CNT_STREAM_ERR = 12'h0C0;

  localparam int unsigned ID_VALUE = 32'h4950_5211;

  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_SOFT_RESET = 1;
  localparam int CTRL_COMMIT = 2;
  localparam int CTRL_QRESET = 3;

  localparam int ST_IDLE = 0;
  localparam int ST_DESC_HALT = 1;
  localparam int ST_LOCKED = 2;
  localparam int ST_COMMIT_PENDING = 3;
  localparam int ST_RPT_WAIT = 4;
  localparam int ST_COMMIT_HELD = 5;

  localparam int INT_RECORD = 0;
  localparam int INT_DESC_ERR = 1;
  localparam int INT_WRITE_ERR = 2;
  localparam int INT_STREAM_ERR = 3;
  localparam int INT_SLIP = 4;
  localparam int INT_DROP = 5;
  localparam int INT_REJECT = 6;
  localparam int INT_TIMEJUMP = 7;

  // timing, runs start away from the frame number wrap
  localparam int SFN0 = 100;
  localparam int SLOT_SAMPLES = 61440;
  localparam int SLOT_CYCLES = 245760;
  localparam int FRAME_SAMPLES = 1228800;
  localparam int SLOTS_PER_FRAME = 20;
  localparam int REC_WORDS = 136;
  localparam int REC_BEATS = 34;
  localparam int DESC_BEATS = 44;
  localparam int ENTRY_BYTES = 1024;

  localparam int ALPHA_RESET = 'h0300;
  localparam int BETA_RESET = 'h0A00;
  localparam int LIMIT_SHORT_RESET = 24576;
  localparam int LIMIT_LONG_RESET = 73728;
  localparam int FABRIC_RESET = 4096;
  localparam int GAMMA_RESET = 'h006400;
  localparam int K_MAX = 4;

  // filter support after the last kept sample, by decimation
  function automatic int support_of(int unsigned desc[256]);
    return ipr_desc_field(desc, "SCS") >= SCS_15K ? 128 : 1024;
  endfunction

  function automatic bit is_long(int unsigned desc[256]);
    return ipr_desc_field(desc, "SCS") <= SCS_5K;
  endfunction

  function automatic int fdm_of(int unsigned desc[256]);
    return 1 << ipr_desc_field(desc, "FDM_LOG2");
  endfunction

  function automatic string reason_name(int reason);
    case (reason)
      R_ACCEPT: return "ACCEPT";
      R_INVALID: return "INVALID";
      R_REGION: return "REGION";
      R_LATE: return "LATE";
      R_ORDER: return "ORDER";
      R_BUDGET: return "BUDGET";
      R_DROPPED: return "DROPPED";
      R_STREAM: return "STREAM";
      R_TIMEJUMP: return "TIMEJUMP";
      default: return $sformatf("REASON%0d", reason);
    endcase
  endfunction

endpackage
