// REFERENCE MODEL
import "DPI-C" function void mrcm_init(input int num_ports, input int num_streams);
import "DPI-C" function void mrcm_frame_end(input longint cycle, input bit [63:0] mask);
import "DPI-C" function int mrcm_request(input longint cycle, input int port, input int stream,
                                         input int frame, input int block, input int mad,
                                         input int vod, input int p0, output int qp,
                                         output int status);
import "DPI-C" function void mrcm_response(input int port, input int id, input int tag);
import "DPI-C" function void mrcm_feedback(input longint cycle, input int port, input int tag,
                                           input int stream, input int frame, input int block,
                                           input int bits);
import "DPI-C" function int mrcm_apb_write(input longint cycle, input int addr, input int data,
                                           input int strb);
import "DPI-C" function int mrcm_apb_read(input longint cycle, input int addr, output int data,
                                          output int mask);
import "DPI-C" function int mrcm_irq(input longint cycle);
import "DPI-C" function int mrcm_twin_qp(input int id);
import "DPI-C" function int mrcm_frame_target(input int stream, input int frame,
                                              output longint target);
import "DPI-C" function int mrcm_frame_record(input int stream, input int frame, output int level,
                                              output longint target, output int frame_qp,
                                              output int sigma, output int xi2,
                                              output int log2_xi1, output int xoff);
