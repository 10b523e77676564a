// BLOCK ITEMS
localparam int FB_SEND = 0;  // feedback at its due cycle
localparam int FB_DROP = 1;  // feedback never sent
localparam int FB_HOLD = 2;  // feedback held until the test releases it

// Value the reference model gives where the specification leaves a result open in that cycle.
localparam int MODEL_UNKNOWN = -1;

class block_item;
  int id;
  int port;
  int stream;
  int frame;
  int block;
  int mad;
  int vod;
  int p0;
  longint at_cycle = -1;  // directed requests: earliest cycle
  int want_status = -1;  // directed requests: the status the test expects
  int exp_qp;
  int exp_status;
  longint accept_cycle;
  longint port_number;  // requests its port accepted before it since reset
  longint valid_cycle = -1;
  bit responded;
  int tag;
  int rsp_qp;
  longint fb_due;
  int fb_action = FB_SEND;
  longint fb_release = -1;
  longint fb_accept_cycle = -1;
endclass

class feedback_item;
  block_item source;  // null for injected feedback
  int tag;
  int stream;
  int frame;
  int block;
  int bits;
  longint due;
  bit urgent;  // sent ahead of the scheduled feedback of its port
endclass

class apb_command;
  int id;
  bit write;
  int addr;
  int data;
  int strb;
  int rdata;
  bit slverr;
  bit aborted;  // given up by apb_abandon
  longint setup_cycle;  // -1 when set up in the last cycle of reset
  longint accept_cycle;
  longint port_number;  // requests its port accepted before it since reset
endclass

// STATISTICS PATTERNS
localparam int PATTERN_NATURAL = 0;
localparam int PATTERN_LETTERBOX = 1;
localparam int PATTERN_FADE = 2;
localparam int PATTERN_STILL = 3;  // every frame has the same statistics
localparam int PATTERN_SPREAD = 4;  // MAD codes 16 to 400 and VOD codes 100 to 40,000, drawn apart

// ENTROPY-CODER PLANTS
localparam int PLANT_DRIFT = 0;  // model form with drifting parameters and 15% noise
localparam int PLANT_UNIFORM = 1;  // 60 to 240 bits per block whatever the QP
localparam int PLANT_STEADY = 2;  // xi1 120, xi2 -30 and sigma 1, with 5% noise
