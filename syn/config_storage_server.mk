# OpenROAD flow settings for the storage-server configuration (make synth).
FA_CFG_PARAM := fa_pkg::FA_CFG_STORAGE_SERVER
include $(dir $(lastword $(MAKEFILE_LIST)))orfs_common.mk

# Synthesis and timing only. Under FA_RAM_MACROS the RAM wrappers tile every array over 4,096
# bits onto the register-file macros of orfs_common.mk (receive FIFO 512 x 137, transmit FIFO
# 128 x 133, the arbiter's reorder buffer 512 x 130), so that the macros' clock-to-output and
# the wrappers' bank multiplexers are timed. An array over 4,096 bits that does not go through
# a wrapper would be shrunk by the flow to one row and listed in synth_mocked_memories.txt
# (mocked_memories.rpt): its logic around is mapped and timed, the array itself is not.
export VERILOG_DEFINES += -DFA_RAM_MACROS
export SYNTH_MOCK_LARGE_MEMORIES = 1
