package corr_tb_pkg;

  import "DPI-C" function int corr_ref_setup(
    input int tag,
    input int seed,
    input int lcode,
    input int fdm_log2,
    input int log2n,
    input int smask,
    input int nroot,
    input int bin0,
    input int bin1,
    input int bin2,
    input int bin3,
    input int bin4,
    input int bin5,
    input int bin6,
    input int bin7
  );
  import "DPI-C" function int corr_ref_compute(input int tag);
  import "DPI-C" function int corr_ref_clone(
    input int tag,
    input int copy
  );
  import "DPI-C" function void corr_ref_set_point(
    input int tag,
    input int s,
    input int b,
    input int v_i,
    input int v_q
  );
  import "DPI-C" function int corr_ref_fresh_shift(
    input int tag,
    input int f,
    input int s
  );
  import "DPI-C" function void corr_ref_set_shift(
    input int tag,
    input int f,
    input int s,
    input int sh
  );
  import "DPI-C" function int corr_ref_recompute(input int tag);
  import "DPI-C" function int corr_ref_fout_exp(
    input int tag,
    input int s
  );
  import "DPI-C" function int corr_ref_fout_i(
    input int tag,
    input int s,
    input int b
  );
  import "DPI-C" function int corr_ref_fout_q(
    input int tag,
    input int s,
    input int b
  );
  import "DPI-C" function int corr_ref_root_i(
    input int tag,
    input int r,
    input int e
  );
  import "DPI-C" function int corr_ref_root_q(
    input int tag,
    input int r,
    input int e
  );
  import "DPI-C" function int corr_ref_shift(
    input int tag,
    input int f,
    input int s
  );
  import "DPI-C" function int corr_ref_njob(input int tag);
  import "DPI-C" function int corr_ref_job_f(
    input int tag,
    input int k
  );
  import "DPI-C" function int corr_ref_job_r(
    input int tag,
    input int k
  );
  import "DPI-C" function int corr_ref_job_s(
    input int tag,
    input int k
  );
  import "DPI-C" function int corr_ref_job_exp(
    input int tag,
    input int k
  );
  import "DPI-C" function longint corr_ref_job_point(
    input int tag,
    input int k,
    input int e
  );
  import "DPI-C" function int corr_ref_nprof(input int tag);
  import "DPI-C" function int corr_ref_prof_exp(
    input int tag,
    input int j
  );
  import "DPI-C" function longint corr_ref_prof_sum(
    input int tag,
    input int j
  );
  import "DPI-C" function int unsigned corr_ref_prof_word(
    input int tag,
    input int j,
    input int b
  );
  import "DPI-C" function void corr_ref_ifft_put(
    input int e,
    input int zi,
    input int zq
  );
  import "DPI-C" function int corr_ref_ifft_run(
    input int log2m,
    input int in_exp
  );
  import "DPI-C" function int corr_ref_ifft_i(input int k);
  import "DPI-C" function int corr_ref_ifft_q(input int k);

  import "DPI-C" function void corr_ref_comb_point(input int k, input int wi, input int wq);
  import "DPI-C" function void corr_ref_comb_job(input int slot, input int first, input int log2m,
                                                 input int out_exp);
  import "DPI-C" function int unsigned corr_ref_comb_word(input int slot, input int k);
  import "DPI-C" function int corr_ref_comb_exp(input int slot);
  import "DPI-C" function longint corr_ref_comb_sum(input int slot, input int log2m);

  int errors = 0;
  int checks = 0;

  // stalls of the root generator stub in percent
  int rg_stall = 30;
  // the transform stub refuses a new job this often, in percent
  int core_refuse = 20;
  // checks are ignored while this is clear, around a reset
  bit checking = 1'b1;

  function automatic void check(input bit ok, input string what);
    if (!checking) return;
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic int bitrev(input int value, input int bits);
    int r = 0;
    for (int i = 0; i < bits; i++) r |= ((value >> i) & 1) << (bits - 1 - i);
    return r;
  endfunction

  function automatic int seq_len(input int lcode);
    case (lcode)
      0: return 139;
      1: return 571;
      2: return 839;
      default: return 1151;
    endcase
  endfunction

  function automatic int ifft_log2(input int lcode);
    case (lcode)
      0: return 8;
      3: return 11;
      default: return 10;
    endcase
  endfunction

endpackage
