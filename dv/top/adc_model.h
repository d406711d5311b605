#ifndef ADC_MODEL_H
#define ADC_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define ADC_MAX_LANES 256
#define ADC_TAPS 32

int adc_open(const char *base);
int adc_cfg_int(const char *key, int fallback);
double adc_cfg_real(const char *key, double fallback);
void adc_restart(void);
void adc_next(int tr_phase, svBitVecVal *xi, svBitVecVal *xq, svBitVecVal *yi, svBitVecVal *yq);

#ifdef __cplusplus
}
#endif

#endif
