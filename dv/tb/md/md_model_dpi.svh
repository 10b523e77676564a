// REFERENCE MODEL
import "DPI-C" function void mdm_reset(input int num_ports, input int num_streams);
import "DPI-C" function int mdm_apb(input longint cycle, input int write, input int addr,
                                    input int wdata, input int strb, output int rdata);
import "DPI-C" function void mdm_beat(input longint cycle, input int port, input int first,
                                      input int last, input int stream, input int frame,
                                      input int block, input int qp, input int level,
                                      input int count, input int kind, input int side,
                                      input int residual[32]);
import "DPI-C" function int mdm_decision(input int port, output int stream, output int frame,
                                         output int block, output int status, output int best,
                                         output longint cost, output longint distortion,
                                         output int rate, output int cbf, output int zeros);
import "DPI-C" function int mdm_irq(input longint cycle);
