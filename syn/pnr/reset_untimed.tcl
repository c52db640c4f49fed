# The reset fans out to every register unbuffered until placement, so the
# floorplan step times data pins only.
set_false_path -from [get_ports rst_n]
