#ifndef PZL_MODEL_H
#define PZL_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// handle
void* pzl_model_create(int num_carriers);
void pzl_model_destroy(void* handle);

// rst_n asserted: every register and state to its reset value
void pzl_model_reset(void* handle);

// an apb access completing in cycle t, called before pzl_model_cycle for cycle t
int pzl_model_apb_write(void* handle, int addr, int data, int strb);
int pzl_model_apb_read(void* handle, int addr, int* data);

// input port in cycle t, once per cycle after the internal reset has ended
void pzl_model_cycle(void* handle, int tvalid, int tdata, int tuser);

// process every cycle given so far; later calls continue normally
void pzl_model_flush(void* handle);

// expected symbols of one carrier, in order, as output beats with DROP = 0
int pzl_model_available(void* handle, int carrier);
int pzl_model_pop(void* handle, int carrier, long long* beat);

#ifdef __cplusplus
}
#endif

#endif
