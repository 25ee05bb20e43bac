# The request switch carries the read requests and write beats of four ports
# and eight slices (about 5,000 pins). Its die is set by the pin ring at
# 8 pins per um of edge, below the 9 that the slc2 crossbar placed.
export DIE_AREA = 0 0 160 160
include $(SLC_PNR_DIR)/unit.mk
