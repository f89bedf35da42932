#ifndef CUWB_MODEL_H
#define CUWB_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// packet model

// Runs one packet from a stimulus folder; t0 is the system time of chip 0 in 1/128 chip. 0 on success.
int cuwb_model_run(const char* stim_dir, long long t0);
// The same with an ABORT write whose setup cycle is abort_cycle cycles after the arm cycle A.
int cuwb_model_run_abort(const char* stim_dir, long long t0, int abort_cycle);
// Text of the last failure of cuwb_model_run, empty after a success.
const char* cuwb_model_error(void);
// Number of range breaches of the last run, values the specification says cannot overflow.
int cuwb_model_warnings(void);
// Text of breach index.
const char* cuwb_model_warning(int index);
// Register value as the block would read after the packet (results, counters, STATUS, configuration).
unsigned cuwb_model_reg(int addr);
// CIR window word: mem 0 preamble (taps 0 to 1023), mem 1 STS (taps 0 to 255), field 0 to 3.
unsigned cuwb_model_cir(int mem, int field, int tap);
// Preamble CIR tap as stored, field 0 real, 1 imaginary.
int cuwb_model_pre_cir(int tap, int field);
// STS CIR word, field 0 and 1 coherent real and imaginary, 2 and 3 non-coherent bits 31:0 and 48:32.
int cuwb_model_sts_cir(int tap, int field);
// 1 when the STS CIR memory was written by this packet, so its words are known.
int cuwb_model_sts_cir_known(void);
// 0 when an abort cut the first pass short, which leaves the unwritten preamble taps undefined.
int cuwb_model_pre_cir_known(void);
// EVENTS bits raised during the packet.
int cuwb_model_events(void);
// Relative timestamp RES_TS minus T0, bits 31:0 and bits 39:32.
unsigned cuwb_model_ts_rel_lo(void);
unsigned cuwb_model_ts_rel_hi(void);

// trace of the last run; kinds and fields are listed in CUWB_TRACE_* below
int cuwb_model_trace_count(int kind);
long long cuwb_model_trace(int kind, int index, int field);

// configuration for the unit-level calls, reset values until written
void cuwb_model_cfg_reset(void);
void cuwb_model_cfg_write(int addr, unsigned data);

// cuwb_acq: one stream cycle into the fold, then one call per finished block
void cuwb_model_acq_start(void);
void cuwb_model_acq_sample(int chip, int re0, int im0, int re1, int im1);
// SFD timeout: search again with no candidate, folds kept.
void cuwb_model_acq_timeout(void);
// Despread symbol value for qualification, start sample as on sym_t.
void cuwb_model_acq_symbol(int start, int re, int im);
// Correlates block b; evaluate 1 when the unit is searching at the pass start. Returns the detection.
int cuwb_model_acq_block(int block, int evaluate);
// Block CIR lag of the last block, field 0 real, 1 imaginary.
int cuwb_model_acq_lag(int lag, int field);
// Lag at a rank of the keyed list of the last block, as the estimate and the loop use it, or -1 past the end.
int cuwb_model_acq_key(int rank);
// Result of the last block, field as CUWB_ACQ_* below.
long long cuwb_model_acq_result(int field);
// One cycle of the whole unit after cuwb_model_acq_start, the first call being cycle A+1, with the inputs of
// that cycle. It steps a unit of its own, apart from the sample, symbol and block calls above.
void cuwb_model_acq_cycle(int valid, int chip, int re0, int im0, int re1, int im1, int sym_valid, int sym_start,
                          int sym_re, int sym_im, int match, int timeout, int abort);
// o_nco and o_evt in the cycle last stepped, field as CUWB_ACQ_OUT_* below.
long long cuwb_model_acq_out(int field);

// cuwb_sts_corr: one delayed stream cycle with its pulse; returns 1 in a cycle with bank ready
void cuwb_model_corr_start(void);
int cuwb_model_corr_cycle(int valid, int chip, int re0, int im0, int re1, int im1, int blank, int pulse_valid, int pol,
                          int seg, int first, int last, int odd);
// Bank tap, field 0 real, 1 imaginary; release clears the bank as i_bank_rel does.
int cuwb_model_corr_bank(int bank, int tap, int field);
void cuwb_model_corr_release(int bank);
// Segment and bank of the last ready, field 0 bank, 1 segment, 2 last_seg.
int cuwb_model_corr_ready(int field);
// Pulse energy E[tap] of the packet so far, final once the last segment has been handed.
unsigned long long cuwb_model_corr_energy(int tap);
// o_energy[tap] in the cycle last stepped, which shows the samples added up to six cycles before.
unsigned long long cuwb_model_corr_energy_out(int tap);
// Blanked samples B[tap] of the packet so far, final once the last segment has been handed.
unsigned cuwb_model_corr_blank(int tap);
// o_blank[tap] in the cycle last stepped, which shows the samples added up to six cycles before.
unsigned cuwb_model_corr_blank_out(int tap);

// cuwb_fp: one pass of taps, then the evaluation
void cuwb_model_fp_start(int sts);
void cuwb_model_fp_tap(int addr, unsigned long long pow);
// Evaluates the pass; win_base and pre_fp are used by the STS pass only, with no aligner terms.
void cuwb_model_fp_eval(int win_base, int pre_fp);
// The same with the aligner terms of the timestamp (slip at the match, fraction sum, fraction at the RMARKER).
void cuwb_model_fp_eval_ts(int win_base, int pre_fp, int slip, unsigned frac_sum, int frac_rmarker);
// Result of the last evaluation, field as CUWB_FP_* below.
long long cuwb_model_fp_result(int field);
// Preamble reference of the next STS evaluation: pre_none, the power code and pass count of F, and the combining
// mode. cuwb_model_fp_start clears it.
void cuwb_model_fp_reference(int pre_none, int pre_pow, int pre_n, int noncoh);
// Pulse energy E[tap] for the next STS evaluation, of the pass calls and of the stepped unit alike. It is kept
// until set again, and the stepped unit takes it with the last tap of the STS pass.
void cuwb_model_fp_energy(int tap, unsigned long long energy);
// Blanked samples B[tap] for the next STS evaluation, kept and taken as the energy is.
void cuwb_model_fp_blank(int tap, unsigned count);
// One cycle of the whole unit after cuwb_model_fp_arm, the arm cycle being the first call, with the inputs of that
// cycle (sts selects the input of the beat). It steps a unit of its own, apart from the pass calls above.
void cuwb_model_fp_arm(void);
void cuwb_model_fp_cycle(int abort, int valid, int first, int last, int sts, int addr, unsigned long long pow,
                         int blk_start, int confirm, int lag, int match, int timeout, int rmarker, int slip,
                         int win_base, unsigned frac_sum, int frac_rmarker, int noncoh);
// Outputs in the cycle last stepped and the result of the last STS pass, field as CUWB_FP_OUT_* below.
long long cuwb_model_fp_out(int field);

#ifdef __cplusplus
}
#endif

// trace kinds
#define CUWB_TRACE_FE 0        // index sample k: 0 re, 1 im (derotated and clamped, before the aligner)
#define CUWB_TRACE_STREAM 1    // index cycle: 0 valid, 1 chip, 2 s0.re, 3 s0.im, 4 s1.re, 5 s1.im, 6 blank, 7 frac
#define CUWB_TRACE_BLOCK 2     // index pass: 0 block, 1 pass start, 2 peak lag, 3 peak power, 4 off-peak sum,
                               // 5 det, 6 evaluated, 7 outcome, 8 symbol count, 9 qualified, 10 metric,
                               // 11 candidate window lag or -1, 12 candidate test
#define CUWB_TRACE_SYMBOL 3    // index symbol: 0 number, 1 start, 2 re, 3 im, 4 cycle, 5 match, 6 lhs, 7 rhs,
                               // 8 lost, 9 loss count, 10 index in the run
#define CUWB_TRACE_PASS 4      // index pass: 0 block
#define CUWB_TRACE_PRE_FP 5    // index preamble evaluation: 0 cycle of the last tap, 1 tap or -1 for none, 2 block end sample
#define CUWB_TRACE_FREEZE 6    // index 0 if frozen: 0 freeze cycle, 1 tap F, 2 F from a pass result
#define CUWB_TRACE_PULSE 7     // index consumed pulse: 0 cycle, 1 segment, 2 pulse, 3 due chip, 4 delivered
#define CUWB_TRACE_SEGMENT 8   // index segment pass: 0 segment, 1 ready cycle, 2 phase, 3 product re, 4 product im,
                               // 5 u, 6 v, 7 reliable
#define CUWB_TRACE_BANK 9      // index 256*pass + tap: 0 re, 1 im (bank as handed to combining)
#define CUWB_TRACE_SCALAR 10   // index below, field 0
#define CUWB_TRACE_PLACED 11   // index placed pulse: 0 cycle, 1 slot start chip
#define CUWB_TRACE_NOTCH 12    // index detector window: 0 end pair, 1 power, 2 lag-1 re, 3 lag-1 im, 4 lag-32 re,
                               // 5 lag-32 im, 6 detect, 7 frequency

// scalar indices
#define CUWB_SCALAR_CONFIRM_CYCLE 0
#define CUWB_SCALAR_CONFIRM_LAG 1
#define CUWB_SCALAR_GRID 2
#define CUWB_SCALAR_MATCH_CYCLE 3
#define CUWB_SCALAR_RMARKER 4
#define CUWB_SCALAR_PRE_FP 5
#define CUWB_SCALAR_WIN_BASE 6
#define CUWB_SCALAR_FRAC_SUM 7
#define CUWB_SCALAR_FRAC_RMARKER 8
#define CUWB_SCALAR_DONE_CYCLE 9
#define CUWB_SCALAR_END_CYCLE 10
#define CUWB_SCALAR_LATE_PULSES 11
#define CUWB_SCALAR_SFD_TIMEOUTS 12
#define CUWB_SCALAR_FALSE_DETS 13
#define CUWB_SCALAR_NOTCH_PAIR 14
#define CUWB_SCALAR_NOTCH_FREQ 15
#define CUWB_SCALAR_PRE_LOSSES 16
#define CUWB_SCALAR_CONS_CAUSES 17  // of INCONSISTENT with a result: bit 0 position, window power, NO_FP or
                                    // PRE_NONE, bit 1 power per pulse, bit 2 coherence, bit 3 blanking
#define CUWB_SCALAR_COUNT 18

// acq result fields
#define CUWB_ACQ_PEAK_LAG 0
#define CUWB_ACQ_PEAK_POW 1
#define CUWB_ACQ_SUM_OFF 2
#define CUWB_ACQ_DET 3
#define CUWB_ACQ_OUTCOME 4
#define CUWB_ACQ_CONFIRMED 5
#define CUWB_ACQ_CANDIDATE 6
#define CUWB_ACQ_GRID 7
#define CUWB_ACQ_QUALIFIED 8
#define CUWB_ACQ_SYM_COUNT 9
#define CUWB_ACQ_METRIC 10
#define CUWB_ACQ_CAND_LAG 11
#define CUWB_ACQ_CAND_PASS 12

// acq cycle outputs
#define CUWB_ACQ_OUT_NCO_VALID 0
#define CUWB_ACQ_OUT_NCO_INC 1
#define CUWB_ACQ_OUT_NCO_PHASE 2
#define CUWB_ACQ_OUT_NCO_DRIFT 3
#define CUWB_ACQ_OUT_FREQ 4
#define CUWB_ACQ_OUT_CONFIRM 5
#define CUWB_ACQ_OUT_FALSE_DET 6
#define CUWB_ACQ_OUT_BLK_START 7
#define CUWB_ACQ_OUT_BLK_VALID 8
#define CUWB_ACQ_OUT_BLK_FIRST 9
#define CUWB_ACQ_OUT_BLK_LAST 10
#define CUWB_ACQ_OUT_BLK_QUALIFIED 11
#define CUWB_ACQ_OUT_BLK_LAG 12
#define CUWB_ACQ_OUT_BLK_RE 13
#define CUWB_ACQ_OUT_BLK_IM 14
#define CUWB_ACQ_OUT_LAG 15
#define CUWB_ACQ_OUT_GRID 16

// fp result fields
#define CUWB_FP_NO_FP 0
#define CUWB_FP_INCONSISTENT 1
#define CUWB_FP_TS_REL 2
#define CUWB_FP_TAP 3
#define CUWB_FP_FRAC 4
#define CUWB_FP_POW 5
#define CUWB_FP_PEAK_POW 6
#define CUWB_FP_NOISE 7
#define CUWB_FP_QUALITY 8
#define CUWB_FP_THR 9
#define CUWB_FP_PEAK_INDEX 10
#define CUWB_FP_PRE_TAP 11
#define CUWB_FP_INCOHERENT 12
#define CUWB_FP_ENERGY 13
#define CUWB_FP_BLANKED 14
#define CUWB_FP_BLANK_FP 15
#define CUWB_FP_BLANK_MIN 16

// fp cycle outputs and result
#define CUWB_FP_OUT_PRE_VALID 0
#define CUWB_FP_OUT_PRE_TAP 1
#define CUWB_FP_OUT_DONE 2
#define CUWB_FP_OUT_NO_FP 3
#define CUWB_FP_OUT_INCONSISTENT 4
#define CUWB_FP_OUT_PRE_NONE 5
#define CUWB_FP_OUT_TS_REL 6
#define CUWB_FP_OUT_TAP 7
#define CUWB_FP_OUT_FRAC 8
#define CUWB_FP_OUT_POW 9
#define CUWB_FP_OUT_PEAK_POW 10
#define CUWB_FP_OUT_NOISE 11
#define CUWB_FP_OUT_QUALITY 12
#define CUWB_FP_OUT_PRE_FP 13
#define CUWB_FP_OUT_PRE_POW 14
#define CUWB_FP_OUT_PRE_N 15
#define CUWB_FP_OUT_LEVEL_PRE 16
#define CUWB_FP_OUT_LEVEL_STS 17
#define CUWB_FP_OUT_SHORT 18
#define CUWB_FP_OUT_OTHER 19
#define CUWB_FP_OUT_INCOHERENT 20
#define CUWB_FP_OUT_ENERGY 21
#define CUWB_FP_OUT_INDEX 22
#define CUWB_FP_OUT_BLANKED 23
#define CUWB_FP_OUT_BLANK_FP 24
#define CUWB_FP_OUT_BLANK_MIN 25

#endif
