# Router hook: the virtual port clock follows the latency of the tree
align_virtual_clocks -follow
