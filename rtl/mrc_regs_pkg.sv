// Register selects and the byte merge shared by the parts of mrc_regs.
package mrc_regs_pkg;

  // REGISTER SELECT
  typedef enum logic [4:0] {
    SEL_UNMAPPED,
    SEL_ID,
    SEL_TIMESTAMP,
    SEL_IRQ_LO,
    SEL_IRQ_HI,
    SEL_GUARD,
    SEL_FB_TIMEOUT,
    SEL_MAD_MAX,
    SEL_VOD_MAX,
    SEL_P0_MAX,
    SEL_BLOCK_CAP,
    SEL_FALLBACK_QP,
    SEL_LOOP_CTRL,
    SEL_THRESH,
    SEL_INITQP,
    SEL_SIGMA,
    SEL_XI2,
    SEL_LOG2_XI1,
    SEL_CTX_ADDR,
    SEL_CTX_STATUS,
    SEL_CTX_DATA,
    SEL_SHADOW,
    SEL_CTRL,
    SEL_STATUS,
    SEL_JOB_FRAME,
    SEL_JOB_TIME,
    SEL_ERROR,
    SEL_ERROR_ENABLE,
    SEL_LEDGER
  } reg_sel_e;

  // BYTE MERGE
  function automatic logic [31:0] byte_merge(
      input logic [31:0] old_value, input logic [31:0] write_value, input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? write_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return result;
  endfunction

endpackage
