# The response switch carries a read response and a write ack from every
# slice to every port (about 10,300 pins). Its die is set by the pin ring at
# 8 pins per um of edge, below the 9 that the slc2 crossbar placed.
export DIE_AREA = 0 0 320 320
include $(SLC_PNR_DIR)/unit.mk
