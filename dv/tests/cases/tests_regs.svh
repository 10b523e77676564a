// REGISTER HEADER
// The C side walks sw/include/mrc_regs.h. Every address it lists is read right after reset,
// before any write, and each read is judged by the header and by the model.
import "DPI-C" function int regs_header_count();
import "DPI-C" function int unsigned regs_header_address(input int index);
import "DPI-C" function int regs_header_check(input int index, input int unsigned read_data,
                                             input int read_error);

task automatic test_regs_header();
  apb_command command;
  int count;
  int failures;

  reset_block();
  count = regs_header_count();
  if (count <= 0) begin
    note_mismatch($sformatf("the header check has %0d entries", count));
    return;
  end
  failures = 0;
  for (int i = 0; i < count; i++) begin
    apb_access(1'b0, int'(regs_header_address(i)), 0, 0, command);
    failures += regs_header_check(i, command.rdata, int'(command.slverr));
  end
  $display("register header: %0d addresses read, %0d disagree with the header", count, failures);
  if (failures != 0) note_mismatch($sformatf("%0d reads disagree with the register header",
                                             failures));
endtask
