module mrc_regs_m21_agree #(
    parameter int unsigned INDEX_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               load,
    input logic               stream_region,
    input logic [INDEX_W-1:0] decoded_stream,
    input logic [INDEX_W-1:0] stream,
    input logic               stream_sel,
    input logic               apb_quick,
    input logic               shadow_use,
    input logic               control_use,
    input logic               refusal_use,
    input logic               error_use,
    input logic               read_use,
    input logic               ledger_use
);

  logic started_q = 1'b0;
  logic [INDEX_W-1:0] mutant_stream_q;  // access_q.stream of the faulty unit
  logic differs;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The access flops have no reset, so both units power up with one field.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
      assume (mutant_stream_q == stream);
    end
  end

  // ROW TEXT
  // The decode sets the stream field for every address of the stream region
  // and leaves the default everywhere else.
  always_ff @(posedge clk) begin
    if (load) begin
      mutant_stream_q <= stream_region ? decoded_stream : '1;
    end
  end

  assign differs = (mutant_stream_q != stream);

  // AGREEMENT WHERE THE FIELD IS USED
  // A differing field belongs to a global or unmapped access, which takes
  // the short APB path and selects no stream register.
  always_comb begin
    if (started_q && differs) begin
      assert (!stream_sel && apb_quick);
      assert (!shadow_use);
      assert (!control_use);
      assert (!refusal_use);
      assert (!error_use);
      assert (!read_use);
      assert (!ledger_use);
    end
  end

endmodule

bind mrc_regs mrc_regs_m21_agree #(
    .INDEX_W(INDEX_W)
) u_m21_agree (
    .clk           (clk),
    .rst_n         (rst_n),
    .load          ((apb_state_q == APB_IDLE) && apb_psel && !apb_penable),
    .stream_region ((apb_paddr[15:13] == 3'b001) && (32'(apb_paddr[12:7]) < NUM_STREAMS)),
    .decoded_stream(apb_decode.stream),
    .stream        (access_q.stream),
    .stream_sel    (access_q.sel >= SEL_SHADOW),
    .apb_quick     (apb_state inside {APB_IDLE, APB_LOCAL, APB_COMPLETE}),
    .shadow_use    (apb_shadow_read || shadow_write),
    .control_use   (ctrl_write || port_write),
    .refusal_use   ((apb_state == APB_SHADOW_DATA) && access_write_q),
    .error_use     (write_fire && (access_q.sel inside {SEL_ERROR, SEL_ERROR_ENABLE})),
    .read_use      ((apb_state == APB_LOCAL) && (access_q.sel >= SEL_CTRL)),
    .ledger_use    (apb_state == APB_LEDGER_WAIT)
);
