#ifndef MRC_MD_MODEL_H
#define MRC_MD_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

// 4X4 FUNCTIONS
// Blocks are 16 ints in raster order. A rate set is 66 ints in the order
// Tcbf0, Tcbf1, Tlast[16], Tsig[16], Tzero[16], Tmag[16].
void mdm_forward(const int* residual, int* coef);
void mdm_quantize(const int* coef, int qp, int rounding, int skip, int* level);
void mdm_dequantize(const int* level, int qp, int* dequant);
void mdm_inverse(const int* dequant, int* recon);
long long mdm_sse(const int* residual, const int* recon);
int mdm_block_rate(const int* level, const int* rate_set);
int mdm_chroma_qp(int qp, int offset);
long long mdm_lambda(int factor, int qp);
long long mdm_weight(long long distortion, int qp_difference);

// One 4x4 block through a lane. A skip block has rate 0, cbf 0 and 16 zeros.
void mdm_lane(const int* residual, int qp, int rounding, int skip, const int* rate_set,
              long long* sse, int* rate, int* cbf, int* zeros);

// ENGINE
// Calls come in nondecreasing cycle order. mdm_apb is called with the first
// cycle of the access phase, before the beats accepted in that cycle, and
// returns pslverr. mdm_beat is called for every accepted beat with the cycle it
// was accepted in; residual holds residual[0] then residual[1], 32 ints.
void mdm_reset(int num_ports, int num_streams);
int mdm_apb(long long cycle, int write, int addr, int wdata, int strb, int* rdata);
void mdm_beat(long long cycle, int port, int first, int last, int stream, int frame, int block,
              int qp, int level, int count, int kind, int side, const int* residual);

// The next decision of a port in order, once its closing beat has been given.
// Returns 0 when the port has none waiting.
int mdm_decision(int port, int* stream, int* frame, int* block, int* status, int* best,
                 long long* cost, long long* distortion, int* rate, int* cbf, int* zeros);

// The level of md_host_irq in cycle t.
int mdm_irq(long long cycle);

#ifdef __cplusplus
}
#endif

#endif
