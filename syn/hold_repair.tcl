# The clock tree of mrc_fit is about 350 ps deep, because it is balanced with
# the tree inside the engine block, while the inputs arrive 130 ps after the
# clock at the port. Some 2,300 input paths then miss hold, more than the
# usual limit on hold buffers covers, so hold is repaired here again with a
# higher limit and the cells are legalized after it.
repair_timing -hold -max_buffer_percent 60
detailed_placement
check_placement -verbose
