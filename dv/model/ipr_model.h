#ifndef IPR_MODEL_H
#define IPR_MODEL_H

/* Arguments use only DPI-friendly types. A descriptor is the 1,024-byte ring
 * entry as 256 little-endian words, a record is 136 words (544 bytes), and
 * ipr_model_run fills one record per frequency occasion, so its array holds
 * 8 x 136 words. Times are the labels of the sample count at 122.88 Msps,
 * SFN * 1,228,800 + sample in frame, modulo 1,024 frames. The count itself
 * runs free, so only differences of times within one labelling are used. */

#ifdef __cplusplus
extern "C" {
#endif

#define IPR_DESC_WORDS 256
#define IPR_REC_WORDS 136
#define IPR_MAX_FO 8
#define IPR_RECS_WORDS (IPR_MAX_FO * IPR_REC_WORDS)
#define IPR_FRAME_SAMPLES 1228800
#define IPR_TIME_WRAP (1024 * IPR_FRAME_SAMPLES)

/* reason codes */
#define IPR_ACCEPT 0
#define IPR_REASON_INVALID 1
#define IPR_REASON_REGION 2
#define IPR_REASON_LATE 3
#define IPR_REASON_ORDER 4
#define IPR_REASON_BUDGET 5
#define IPR_REASON_DROPPED 6
#define IPR_REASON_STREAM 7
#define IPR_REASON_TIMEJUMP 8

/* receiver modes */
#define IPR_MODE_FIXED 0
#define IPR_MODE_DOUBLE 1

/* reset value of GAMMA, 100.0 */
#define IPR_GAMMA_RESET 0x006400
#define IPR_MAX_K 4

/* error returns */
#define IPR_ERR_ARG (-1)
#define IPR_ERR_DESC (-2)
#define IPR_ERR_FULL (-3)

/* format codes for ipr_desc_build */
#define IPR_FMT_0 0
#define IPR_FMT_1 1
#define IPR_FMT_2 2
#define IPR_FMT_3 3
#define IPR_FMT_A1 4
#define IPR_FMT_A2 5
#define IPR_FMT_A3 6
#define IPR_FMT_B1 7
#define IPR_FMT_B2 8
#define IPR_FMT_B3 9
#define IPR_FMT_B4 10
#define IPR_FMT_C0 11
#define IPR_FMT_C2 12

/* descriptor build: header of a standard format */
/* Returns 0, or IPR_ERR_ARG for a format, SCS or length outside the mode
 * table. scs and lcode are the descriptor codes. Clears the whole entry,
 * sets NCO to 0, every BIN[f] to -L/2 and NROOT = NPRE = 0. With FDM_LOG2
 * above 0 the caller must set every BIN[f] below 2^FDM_LOG2 at least L
 * apart, because the default bins overlap and admission rejects the
 * descriptor as INVALID. */
int ipr_desc_build(unsigned int desc[256], int format, int scs, int lcode,
                   int wide, int fdm_log2, int smask, int cookie);

/* descriptor build: occasion time */
/* l0, nt and ndur for short formats. ndur below 0 keeps the format's own
 * value. */
int ipr_desc_set_time(unsigned int desc[256], int sfn, int subframe,
                      int nslot, int l0, int nt, int ndur);

/* descriptor build: oscillator word */
void ipr_desc_set_nco(unsigned int desc[256], int nco);

/* descriptor build: cancellation count */
/* Sets K, the number of preambles of each frequency occasion cancelled
 * before the second search. Values 5 to 7 fit the field and make the
 * descriptor INVALID. Returns IPR_ERR_ARG outside 0 to 7. */
int ipr_desc_set_k(unsigned int desc[256], int k);

/* descriptor build: first bin of a frequency occasion */
int ipr_desc_set_bin(unsigned int desc[256], int fo, int bin);

/* descriptor build: one root table entry */
int ipr_desc_set_root(unsigned int desc[256], int slot, int u);

/* descriptor build: one preamble table entry */
int ipr_desc_set_preamble(unsigned int desc[256], int p, int root_slot,
                          int cv, int ncs, int nalias, int alias0,
                          int alias1);

/* descriptor build: preambles in NR order */
/* Fills npre preambles of the unrestricted set, C_v = v * ncs (one per root
 * when ncs is 0), taking roots u0, L - u0, u0 + 1, L - u0 - 1 and so on as
 * each root runs out of shifts. Sets NROOT and NPRE. Returns the number of
 * roots used or a negative error. With u0 near L/2 the sequence gives one
 * root to two slots (u0 = 69 at L = 139), which admission accepts but whose
 * preambles then detect each other's UEs. */
int ipr_desc_set_preambles(unsigned int desc[256], int u0, int ncs,
                           int npre);

/* descriptor check: distinct roots */
/* 1 when NROOT is 1 to 64 and no root is held by two of the used root
 * table slots. Random descriptors whose detections are scored draw again
 * until it holds. */
int ipr_desc_roots_distinct(const unsigned int desc[256]);

/* descriptor field read */
/* Named fields: "SCS", "LCODE", "WIDE", "FDM_LOG2", "NREP", "SMASK",
 * "NROOT", "NPRE", "COOKIE", "SFN", "SUBFRAME", "NSLOT", "L0", "NT", "NDUR",
 * "CP", "NU", "GUARD", "NCO", "K". Returns 0 for an unknown name. */
int ipr_desc_field(const unsigned int desc[256], const char *name);

/* occasion timing */
/* Computes the occasion symbol l, t_sym(l), the extended prefix CP', and
 * seq_start, last and arm as times, all with the given timing offset.
 * Returns 0, or IPR_REASON_INVALID when the descriptor fails the field
 * checks. */
int ipr_occasion_times(const unsigned int desc[256], int timing_offset,
                       int *lsym, int *t_sym, int *cp_ext, int *seq_start,
                       int *last, int *arm);

/* time helpers */
int ipr_time(int sfn, int fsample);
int ipr_time_sfn(int time);
int ipr_time_fsample(int time);
/* signed distance a - b on the wrapped time line */
int ipr_time_diff(int a, int b);

/* generator: reset */
/* Removes every UE, sets noise off, gain 0 dB and seeds the per-stream
 * random phases and the noise. Samples are a pure function of the seed and
 * the UE list, so they can be pulled in any order. */
void ipr_gen_reset(int seed);

/* generator: noise */
/* Complex white noise power per stream in dBFS (0 dBFS is a mean |x|^2 of
 * 2^30, a full-scale complex tone). Below -200 turns noise off. */
void ipr_gen_set_noise(double noise_dbfs);

/* generator: gain before quantisation */
/* Multiplies the sum of signals and noise by gain_db before rounding to s16.
 * Values past full scale saturate, so a high gain produces clipped input. */
void ipr_gen_set_gain(double gain_db);

/* generator: saturation count */
/* Number of I or Q values clipped so far by ipr_gen_sample. */
int ipr_gen_clip_count(void);

/* generator: add a UE */
/* Sends preamble index `preamble` of frequency occasion fo of the
 * descriptor's occasion on every stream in stream_mask. delay is in samples
 * at 122.88 Msps (fractional allowed, 0 arrives at the nominal symbol start,
 * the timing offset is not applied), power_dbfs is the mean power per stream
 * of the first path, foff_hz a frequency offset. npaths is 1 to 4, path k
 * defaults to delay + 4k samples and -3k dB. Each path gets its own random
 * phase per stream. Up to 4,096 UEs can be added after a reset. Returns the
 * UE id (0 and up) or a negative error. */
int ipr_gen_add_ue(const unsigned int desc[256], int fo, int preamble,
                   double delay, double power_dbfs, double foff_hz,
                   int npaths, int stream_mask);

/* generator: override one path of a UE */
/* delay relative to the UE delay in samples, gain in dB relative to the UE
 * power. */
int ipr_gen_set_path(int ue, int path, double delay, double gain_db);

/* generator: one sample */
/* Returns I in bits [15:0] and Q in [31:16], two's complement. */
unsigned ipr_gen_sample(int stream, int sfn, int fsample);

/* generator: one sample before quantisation */
/* Signal plus noise times the gain, in s16 units, before rounding and
 * saturation. Both receiver modes read the quantised samples. */
void ipr_gen_sample_raw(int stream, int sfn, int fsample, double *re,
                        double *im);

/* model: reset */
/* Clears the admission schedule and sets the active values to their reset
 * defaults (limits 24576 and 73728, offset 0, allowance 4096). */
void ipr_model_reset(void);

/* model: values taken at admission */
void ipr_model_set_active(int timing_offset, int limit_short,
                          int limit_long, int fabric_allow);

/* model: new labels of the count */
/* The sample labelled old_time is labelled new_time from now on, as after a
 * strobe that realigns the labels. The count runs on, so the committed
 * schedule keeps its clocks and later occasions are placed through the new
 * labels. Every relabel is a time jump: call ipr_model_time_jump after it. */
void ipr_model_relabel(int old_time, int new_time);

/* model: time jump */
/* Cancels every accepted occasion whose arm point is not earlier than the
 * sample of the last ipr_model_relabel (those get TIMEJUMP records) and sets
 * the order reference to the end of the latest occasion armed before it.
 * Without a relabel since the last jump, the count of the last admission
 * takes the place of that sample. The committed schedule is kept. */
void ipr_model_time_jump(void);

/* model: idle period */
/* The count runs on by the given number of frames with no admission and no
 * time jump, so the labels repeat every 1,024 frames. Admissions up to 512
 * frames apart need no call, because the model follows the count through
 * the labels. */
void ipr_model_advance(int frames);

/* model: admission of one descriptor */
/* now is the count when the descriptor is checked, locked the counter
 * state. Returns IPR_ACCEPT or the reason code. seq_start, last and arm are
 * times (valid whenever the fields decode), bound the exact latency bound in
 * clocks (0 when not computed, the context field saturates at 1,048,575).
 * The occasion is placed on the count by its frame difference to now.
 * Every decision updates the committed schedule that the order check and
 * the bound of later occasions see. BUDGET is also returned when a store
 * half that the occasion takes is released too late for its first
 * spectrum. Returns IPR_ERR_FULL when the model
 * runs out of memory. */
int ipr_model_admit(const unsigned int desc[256], int dindex, int now_sfn,
                    int now_fsample, int locked, int *seq_start, int *last,
                    int *arm, int *bound);

/* model: store half of the last accepted occasion */
/* 0 or 1, 2 when it takes both halves, -1 before the first accept after
 * ipr_model_reset. */
int ipr_model_last_half(void);

/* model: latency bound without admission */
/* Bound in clocks of the descriptor if it were admitted now, without
 * changing the schedule. Negative for an invalid descriptor. */
int ipr_model_bound(const unsigned int desc[256]);

/* model: receiver */
/* Computes the records of every frequency occasion of an accepted
 * descriptor from the generator's samples, using the timing offset of the
 * last ipr_model_set_active. mode is IPR_MODE_FIXED or IPR_MODE_DOUBLE.
 * recs holds 8 x 136 words, record f at word 136 f. Returns the number of
 * records written or a negative error. */
int ipr_model_run(const unsigned int desc[256], int dindex, int alpha,
                  int beta, int mode, unsigned int recs[1088]);

/* model: receiver with a cancellation level */
/* As ipr_model_run, with gamma the occasion's copy of GAMMA (24 bits
 * unsigned, 8 fraction bits). ipr_model_run takes the reset value 0x006400.
 * With K = 0 gamma is unused and the records equal those of
 * ipr_model_run. */
int ipr_model_run_gamma(const unsigned int desc[256], int dindex, int alpha,
                        int beta, int gamma, int mode,
                        unsigned int recs[1088]);

/* model: error records */
/* One error record per frequency occasion with the given reason. LSYM is
 * zero when the descriptor is invalid. Returns the number of records. */
int ipr_model_error_records(const unsigned int desc[256], int dindex,
                            int reason, unsigned int recs[1088]);

/* model: record field read */
/* Named fields of a record: "STATUS", "REASON", "FO", "FDM_LOG2", "NDET",
 * "COOKIE", "DINDEX", "SFN", "SUBFRAME", "NSLOT", "LSYM", "NT", "SMASK",
 * "NOISE", "EXP", "NOISE1", "EXP1". */
unsigned ipr_rec_field(const unsigned int rec[136], const char *name);

/* model: preamble entry of a record */
/* Returns DET, and the delay in 1/16 sample and the power mantissa. */
int ipr_rec_preamble(const unsigned int rec[136], int p, int *delay,
                     unsigned *power);

/* model: CANCELLED bit of a preamble entry */
int ipr_rec_cancelled(const unsigned int rec[136], int p);

#ifdef __cplusplus
}
#endif

#endif
