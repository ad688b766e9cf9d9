#ifndef EQ_MODEL_H
#define EQ_MODEL_H

void eqm_reset(int ch);
void eqm_slot(int ch, int order, int dfe, int eq_mode, int cma_step, int lms_step);
int eqm_sample(int ch, int re, int im, int strobe, int *s_re, int *s_im, int *d_re, int *d_im, int *perr);
int eqm_avg(int ch);

#endif
