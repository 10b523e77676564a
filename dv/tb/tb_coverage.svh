// COVER POINTS
localparam int MEET_FE_REQUEST = 0;
localparam int MEET_FE_FEEDBACK = 1;
localparam int MEET_REQUEST_FLUSH = 2;
localparam int MEET_REQUEST_ENABLE = 3;

localparam int BUFFER_OVERFLOW = 0;
localparam int BUFFER_UNDERFLOW = 1;

int cover_status;
int cover_meeting;
int cover_full_port;
int cover_buffer_error;
int cover_release_edges;

covergroup cg_status;
  cp_status: coverpoint cover_status {
    bins ok = {STATUS_OK};
    bins clamped = {STATUS_CLAMPED};
    bins inactive = {STATUS_INACTIVE};
    bins wrong_port = {STATUS_PORT};
    bins bad_frame = {STATUS_FRAME};
    bins no_record = {STATUS_NO_RECORD};
    bins bad_stream = {STATUS_STREAM};
  }
endgroup

covergroup cg_meeting;
  cp_meeting: coverpoint cover_meeting {
    bins frame_end_request = {MEET_FE_REQUEST};
    bins frame_end_feedback = {MEET_FE_FEEDBACK};
    bins request_flush = {MEET_REQUEST_FLUSH};
    bins request_enable = {MEET_REQUEST_ENABLE};
  }
endgroup

covergroup cg_request_fifo_full;
  cp_port: coverpoint cover_full_port {
    bins port[] = {[0 : NUM_PORTS - 1]};
  }
endgroup

covergroup cg_buffer_error;
  cp_error: coverpoint cover_buffer_error {
    bins overflow = {BUFFER_OVERFLOW};
    bins underflow = {BUFFER_UNDERFLOW};
  }
endgroup

cg_status cover_status_group = new();
cg_meeting cover_meeting_group = new();
cg_request_fifo_full cover_fifo_group = new();
cg_buffer_error cover_buffer_group = new();

// The block leaves reset two edges after rst_n rises, and its ready outputs are low until
// then, so sampling waits for the same two edges.
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) cover_release_edges <= 0;
  else if (cover_release_edges < 2) cover_release_edges <= cover_release_edges + 1;
end

// Stream of a completing stream-register access at this offset, or -1.
function automatic int stream_access(int offset);
  int address;
  address = int'(apb_paddr);
  if (!(apb_psel && apb_penable && apb_pready)) return -1;
  if (address < STREAM_BASE || address >= STREAM_BASE + STREAM_STRIDE * NUM_STREAMS) return -1;
  if ((((address - STREAM_BASE) % STREAM_STRIDE) & ~3) != offset) return -1;
  return (address - STREAM_BASE) / STREAM_STRIDE;
endfunction

// Samples are taken at the edge that completes the transfers, from the values before it, as
// the engine observes them.
always @(posedge clk) begin : cover_sample
  bit frame_end;
  int ctrl_stream;
  if (rst_n && cover_release_edges == 2) begin
    frame_end = pipe_mrc_fe_valid && mrc_pipe_fe_ready;
    ctrl_stream = (apb_pwrite && apb_pstrb[0]) ? stream_access(OFFSET_CTRL) : -1;

    // responses
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (mrc_pipe_rsp_valid[p] && pipe_mrc_rsp_ready[p]) begin
        cover_status = int'(mrc_pipe_rsp[p].status);
        cover_status_group.sample();
      end
    end

    // requests against frame ends and CTRL writes
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!(pipe_mrc_req_valid[p] && mrc_pipe_req_ready[p])) continue;
      if (frame_end && pipe_mrc_fe_mask[pipe_mrc_req[p].stream]) begin
        cover_meeting = MEET_FE_REQUEST;
        cover_meeting_group.sample();
      end
      if (ctrl_stream == int'(pipe_mrc_req[p].stream)) begin
        cover_meeting = (apb_pwdata & CTRL_FLUSH) != 0 ? MEET_REQUEST_FLUSH : MEET_REQUEST_ENABLE;
        cover_meeting_group.sample();
      end
    end

    // feedback against frame ends
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ec_mrc_fb_valid[p] && mrc_ec_fb_ready[p] && frame_end &&
          pipe_mrc_fe_mask[ec_mrc_fb[p].stream]) begin
        cover_meeting = MEET_FE_FEEDBACK;
        cover_meeting_group.sample();
      end
    end

    // full request FIFOs
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!mrc_pipe_req_ready[p]) begin
        cover_full_port = p;
        cover_fifo_group.sample();
      end
    end

    // buffer errors read back
    if (!apb_pwrite && stream_access(OFFSET_ERROR) >= 0) begin
      if (apb_prdata[ERR_BUF_OVERFLOW]) begin
        cover_buffer_error = BUFFER_OVERFLOW;
        cover_buffer_group.sample();
      end
      if (apb_prdata[ERR_BUF_UNDERFLOW]) begin
        cover_buffer_error = BUFFER_UNDERFLOW;
        cover_buffer_group.sample();
      end
    end
  end
end
