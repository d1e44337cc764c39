# port delays on the virtual clocks take the arrival of the tree at the registers, from here on
align_virtual_clocks -follow
