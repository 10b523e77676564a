#ifndef MRC_MODEL_H
#define MRC_MODEL_H

#include <stdint.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define MRCM_HAVE_SVDPI 1
#endif
#endif

#ifndef MRCM_HAVE_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

// TESTBENCH INTERFACE
void mrcm_init(int num_ports, int num_streams);
void mrcm_frame_end(long long cycle, const svBitVecVal* mask);
int mrcm_request(long long cycle, int port, int stream, int frame, int block,
                 int mad, int vod, int p0, int* qp, int* status);
void mrcm_response(int port, int id, int tag);
void mrcm_feedback(long long cycle, int port, int tag, int stream, int frame, int block, int bits);
int mrcm_apb_write(long long cycle, int addr, int data, int strb);
int mrcm_apb_read(long long cycle, int addr, int* data, int* mask);
int mrcm_irq(long long cycle);

// DEBUG AND ACCURACY
void mrcm_dump_stream(int stream);
int mrcm_twin_qp(int id);
int mrcm_frame_target(int stream, int frame, long long* target);
int mrcm_frame_record(int stream, int frame, int* level, long long* target, int* frame_qp,
                      int* sigma, int* xi2, int* log2_xi1, int* xoff);
int mrcm_protocol_faults(void);

// Values that the model cannot predict in a given cycle.
#define MRCM_UNKNOWN (-1)

#ifdef __cplusplus
}
#endif

#endif
