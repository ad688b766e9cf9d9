#ifndef EQ_MODEL_H
#define EQ_MODEL_H

enum { EQM_HOLD = 0, EQM_CMA = 1, EQM_LMS = 2 };

void eqm_reset(int ch);
void eqm_slot(int ch, int order, int dfe, int eq_mode, int cma_step, int lms_step, int carrier_enable,
              int carrier_track, int phase_wide, int phase_narrow, int carrier_trk, int offload_shift);
/* cut: cycles from the first read of the symbol's sweep to a restart of the
   channel, EQM_NO_RESTART without one */
#define EQM_NO_RESTART 1000
int eqm_sample(int ch, int data_valid, int re, int im, int strobe, int hold, int cut, int *z_re, int *z_im,
               int *d_re, int *d_im, int *d_hold, int *foff_valid, int *foff);
int eqm_avg(int ch);
int eqm_gain(int ch, int i);
int eqm_gain_track(int ch);
int eqm_lms_age(int ch);
int eqm_handed(int ch);
int eqm_loop(int ch, int field);

/* gain_t as packed in the tuning registers */
#define EQM_GAIN(kp_mantissa, kp_shift, ki_mantissa, ki_shift) \
  (((kp_mantissa) << 14) | ((kp_shift) << 9) | ((ki_mantissa) << 5) | (ki_shift))

#endif
