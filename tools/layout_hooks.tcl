# laypnr hook after the floorplan: the virtual clock of the SDC's port delays
# follows the clock tree from here on, and the setting is kept in the .odb.
# PNR_ALIGN_VIRTUAL_CLOCKS=1 on the flow's command line did not take effect
# (LPN-0034 in every step), so the command is given here.
align_virtual_clocks -follow
