# library unit tests
# the library checkers are added here unless the shared checker list has them
LIB_SOURCES := rtl/lib/lib.f \
  $(filter-out $(file < $(CHECKERS)),$(sort $(wildcard dv/checkers/kp_lib_*_chk.sv)))

TESTS += lib_fifo_d2 lib_fifo_d4 lib_fifo_d8
lib_fifo_d2.TOP := kp_fifo
lib_fifo_d2.SOURCES := $(LIB_SOURCES)
lib_fifo_d2.MODULE := test_fifo
lib_fifo_d2.PARAMS := WIDTH=8 DEPTH=2
lib_fifo_d4.TOP := kp_fifo
lib_fifo_d4.SOURCES := $(LIB_SOURCES)
lib_fifo_d4.MODULE := test_fifo
lib_fifo_d4.PARAMS := WIDTH=16 DEPTH=4
lib_fifo_d8.TOP := kp_fifo
lib_fifo_d8.SOURCES := $(LIB_SOURCES)
lib_fifo_d8.MODULE := test_fifo
lib_fifo_d8.PARAMS := WIDTH=9 DEPTH=8

# the header queue's form, which passes a write through when empty
TESTS += lib_fifo_bypass
lib_fifo_bypass.TOP := kp_fifo
lib_fifo_bypass.SOURCES := $(LIB_SOURCES)
lib_fifo_bypass.MODULE := test_fifo
lib_fifo_bypass.PARAMS := WIDTH=12 DEPTH=4 BYPASS=1

TESTS += lib_skid
lib_skid.TOP := kp_skid
lib_skid.SOURCES := $(LIB_SOURCES)
lib_skid.MODULE := test_skid
lib_skid.PARAMS := WIDTH=24

TESTS += lib_secded_enc lib_secded_dec
lib_secded_enc.TOP := kp_secded_enc
lib_secded_enc.SOURCES := $(LIB_SOURCES)
lib_secded_enc.MODULE := test_secded_enc
lib_secded_dec.TOP := kp_secded_dec
lib_secded_dec.SOURCES := $(LIB_SOURCES)
lib_secded_dec.MODULE := test_secded_dec

TESTS += lib_ram_sp_64x16 lib_ram_sp_2048x72
lib_ram_sp_64x16.TOP := kp_ram_sp
lib_ram_sp_64x16.SOURCES := $(LIB_SOURCES)
lib_ram_sp_64x16.MODULE := test_ram_sp
lib_ram_sp_64x16.PARAMS := DEPTH=64 WIDTH=16 WAKE_CYCLES=4
lib_ram_sp_2048x72.TOP := kp_ram_sp
lib_ram_sp_2048x72.SOURCES := $(LIB_SOURCES)
lib_ram_sp_2048x72.MODULE := test_ram_sp
lib_ram_sp_2048x72.PARAMS := DEPTH=2048 WIDTH=72 WAKE_CYCLES=3

TESTS += lib_ram_1r1w_32x16 lib_ram_1r1w_256x64
lib_ram_1r1w_32x16.TOP := kp_ram_1r1w
lib_ram_1r1w_32x16.SOURCES := $(LIB_SOURCES)
lib_ram_1r1w_32x16.MODULE := test_ram_1r1w
lib_ram_1r1w_32x16.PARAMS := DEPTH=32 WIDTH=16
lib_ram_1r1w_256x64.TOP := kp_ram_1r1w
lib_ram_1r1w_256x64.SOURCES := $(LIB_SOURCES)
lib_ram_1r1w_256x64.MODULE := test_ram_1r1w
lib_ram_1r1w_256x64.PARAMS := DEPTH=256 WIDTH=64

TESTS += lib_ram_lanes_32x4x16
lib_ram_lanes_32x4x16.TOP := kp_ram_lanes
lib_ram_lanes_32x4x16.SOURCES := $(LIB_SOURCES)
lib_ram_lanes_32x4x16.MODULE := test_ram_lanes
lib_ram_lanes_32x4x16.PARAMS := DEPTH=32 LANES=4 LANE_W=16

TESTS += lib_clock_gate lib_reset_sync
lib_clock_gate.TOP := kp_clock_gate
lib_clock_gate.SOURCES := $(LIB_SOURCES)
lib_clock_gate.MODULE := test_clock_gate
lib_reset_sync.TOP := kp_reset_sync
lib_reset_sync.SOURCES := $(LIB_SOURCES)
lib_reset_sync.MODULE := test_reset_sync
lib_reset_sync.PARAMS := STAGES=3

TESTS += lib_sync lib_sync_high
lib_sync.TOP := kp_sync
lib_sync.SOURCES := $(LIB_SOURCES)
lib_sync.MODULE := test_sync
lib_sync.PARAMS := STAGES=2 RESET_VALUE=0
lib_sync_high.TOP := kp_sync
lib_sync_high.SOURCES := $(LIB_SOURCES)
lib_sync_high.MODULE := test_sync
lib_sync_high.PARAMS := STAGES=3 RESET_VALUE=1

# synthesis mapping of the RAM wrappers on stand-ins for the macros, which
# invert their read data on cycles without a read so that the wrappers must
# hold their own output
MACRO_MODELS := $(sort $(wildcard dv/models/*.v))
TESTS += lib_ram_sp_macro lib_ram_1r1w_macro lib_ram_1r1w_macro_wide
lib_ram_sp_macro.TOP := kp_ram_sp
lib_ram_sp_macro.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_sp_macro.MODULE := test_ram_sp
lib_ram_sp_macro.PARAMS := DEPTH=2048 WIDTH=72 WAKE_CYCLES=4
lib_ram_sp_macro.DEFINES := SYNTHESIS
lib_ram_1r1w_macro.TOP := kp_ram_1r1w
lib_ram_1r1w_macro.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_1r1w_macro.MODULE := test_ram_1r1w
lib_ram_1r1w_macro.PARAMS := DEPTH=4096 WIDTH=64
lib_ram_1r1w_macro.DEFINES := SYNTHESIS
lib_ram_1r1w_macro_wide.TOP := kp_ram_1r1w
lib_ram_1r1w_macro_wide.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_1r1w_macro_wide.MODULE := test_ram_1r1w
lib_ram_1r1w_macro_wide.PARAMS := DEPTH=200 WIDTH=100
lib_ram_1r1w_macro_wide.DEFINES := SYNTHESIS

# synthesis mapping of the lane wrapper: its flops, its tiles at the depths in
# use and a tile with padding columns
TESTS += lib_ram_lanes_flop lib_ram_lanes_macro lib_ram_lanes_macro_1024 lib_ram_lanes_macro_padded
lib_ram_lanes_flop.TOP := kp_ram_lanes
lib_ram_lanes_flop.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_lanes_flop.MODULE := test_ram_lanes
lib_ram_lanes_flop.PARAMS := DEPTH=32 LANES=4 LANE_W=16
lib_ram_lanes_flop.DEFINES := SYNTHESIS
lib_ram_lanes_macro.TOP := kp_ram_lanes
lib_ram_lanes_macro.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_lanes_macro.MODULE := test_ram_lanes
lib_ram_lanes_macro.PARAMS := DEPTH=256 LANES=4 LANE_W=16
lib_ram_lanes_macro.DEFINES := SYNTHESIS
lib_ram_lanes_macro_1024.TOP := kp_ram_lanes
lib_ram_lanes_macro_1024.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_lanes_macro_1024.MODULE := test_ram_lanes
lib_ram_lanes_macro_1024.PARAMS := DEPTH=1024 LANES=4 LANE_W=16
lib_ram_lanes_macro_1024.DEFINES := SYNTHESIS
lib_ram_lanes_macro_padded.TOP := kp_ram_lanes
lib_ram_lanes_macro_padded.SOURCES := $(LIB_SOURCES) $(MACRO_MODELS)
lib_ram_lanes_macro_padded.MODULE := test_ram_lanes
lib_ram_lanes_macro_padded.PARAMS := DEPTH=128 LANES=3 LANE_W=20
lib_ram_lanes_macro_padded.DEFINES := SYNTHESIS
