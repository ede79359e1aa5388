# Port delays count from the registers of neighbouring units, which hang on the same tree, so the
# virtual clock of the ports follows this block's tree at every step.
align_virtual_clocks -follow
