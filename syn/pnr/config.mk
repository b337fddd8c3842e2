# OpenROAD flow on ASAP7 for one unit, chosen with PNR_UNIT at PNR_PORTS.
# Included by the flow's Makefile through DESIGN_CONFIG (syn/pnr.mk).

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)_syn
export DESIGN_NICKNAME = $(PNR_UNIT)

# Same sources as unit synthesis: every RTL file but checkers and the top
export VERILOG_FILES = $(filter-out %_chk.sv %_bind.sv %/rtl/top/mcq_top.sv, \
	$(sort $(wildcard $(PNR_REPO)/rtl/*/*.sv))) $(PNR_REPO)/syn/$(PNR_UNIT)_syn.sv
export VERILOG_DEFINES = -D MCQ_NUM_PORTS=$(PNR_PORTS) -D MCQ_ASAP7_MACROS \
	$(addprefix -D ,$(PNR_SIZE_$(PNR_UNIT)))
export SYNTH_HDL_FRONTEND = slang
# The 32-port scheduler loops unroll past slang's default limit
export SYNTH_SLANG_ARGS = --unroll-limit=200000
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export SDC_FILE = $(PNR_REPO)/syn/pnr/constraint.sdc

# Every RAM shape the wrappers can pick (rtl/common/mcq_ram_asap7_pkg.sv)
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
	fakeram7_256x34 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at both. The macros have one Liberty file,
# which both corners read.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The two buffers at reduced size besides the port count: a 128-bit beat,
# and the input buffer with 256 cells. Every queue, pointer, counter and ECC
# structure stays, with narrower data and fewer addresses.
PNR_SIZE_mcq_ingress_buffer = MCQ_DATA_W=128 MCQ_IB_CELLS=256
PNR_SIZE_mcq_output_queue = MCQ_DATA_W=128

# Units bounded by their pins: the ingress port has two beat buses, and the
# crossbar two planes of beats in and out at every port
PNR_UTILIZATION_mcq_ingress_port = 30
# Admission ended with two router DRC violations at 40 % and again at 30 %,
# both M5 spacing between input pins and the clock pin, so its die is larger
PNR_UTILIZATION_mcq_admission = 25
# The 4-port crossbar has 8,380 pins, which would fill most of the pin slots
# of a die sized by utilization, so its die is sized for about 65 % of the
# slots at one track apart
PNR_DIE_mcq_crossbar = 0 0 160 160
PNR_CORE_mcq_crossbar = 2 2 158 158
# Each plane and bit of the crossbar keeps its pins together
# (syn/pnr/crossbar_pins.tcl)
ifeq ($(PNR_UNIT),mcq_crossbar)
export PRE_IO_PLACEMENT_TCL = $(PNR_REPO)/syn/pnr/crossbar_pins.tcl
endif
# The V1 cuts of the platform's rail connection, one at every track, set most
# of the detailed router's memory on the larger dies (2.5 million on the
# crossbar's 160 um die), so the rails of those units are joined every
# 0.54 um instead (syn/pnr/pdn.tcl)
PNR_SPARSE_RAILS = mcq_crossbar mcq_request_agg mcq_csr mcq_match_engine \
	mcq_ingress_buffer mcq_output_queue
ifneq ($(filter $(PNR_UNIT),$(PNR_SPARSE_RAILS)),)
export PDN_TCL = $(PNR_REPO)/syn/pnr/pdn.tcl
endif
ifneq ($(PNR_DIE_$(PNR_UNIT)),)
export DIE_AREA = $(PNR_DIE_$(PNR_UNIT))
export CORE_AREA = $(PNR_CORE_$(PNR_UNIT))
else
export CORE_UTILIZATION = $(or $(PNR_UTILIZATION_$(PNR_UNIT)),40)
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# The ingress port's first routed run spent its time on M2 and M3 spacing,
# with few violations at the pins, so its cells are spread further
PNR_DENSITY_mcq_ingress_port = 0.40
export PLACE_DENSITY ?= $(or $(PNR_DENSITY_$(PNR_UNIT)),0.55)
export MACRO_PLACE_HALO = 2 2
# Pins one track apart, because the beat buses set the die size of the
# small units
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Clock sinks clustered at most 20 um across and ten to a leaf buffer, on
# the units whose registered outputs sit far from the middle of the die. With
# the tool's default clusters a leaf buffer of the output queue hung off a
# long wire with 108 ps of input slew, and its flops clocked 45 ps after the
# reference flop, which a registered output cannot absorb.
PNR_TIGHT_CLOCK = mcq_output_queue mcq_match_engine mcq_ingress_buffer
ifneq ($(filter $(PNR_UNIT),$(PNR_TIGHT_CLOCK)),)
export CTS_CLUSTER_DIAMETER = 20
export CTS_CLUSTER_SIZE = 10
endif

# Buffer the inputs only. A buffer between a registered output and its pin
# adds about 30 ps to the 150 ps that the unit boundaries allow it, and the
# resizer still sizes the driver and buffers a long wire where slew or
# capacitance needs it.
export BUFFER_PORTS_ARGS = -inputs

# Repair hold to 10 ps above zero. The estimate after global routing runs a
# few ps ahead of the extracted parasitics on short input paths. In the
# register block the routed clock wire to a counter RAM macro grew by 15 ps
# over the estimate, and the macro's hold time comes from its one Liberty
# file at both corners, so its repair aims 25 ps above zero.
PNR_HOLD_MARGIN_mcq_csr = 25
export HOLD_SLACK_MARGIN = $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),10)

# The register block's configuration flops drive their pins and also the
# read-back and write merge, and after the clock tree some of those outputs
# need the setup repair, which stops at zero. Its repair aims 10 ps above
# zero, for the same reason as the hold margin.
PNR_SETUP_MARGIN_mcq_csr = 10
ifneq ($(PNR_SETUP_MARGIN_$(PNR_UNIT)),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_MARGIN_$(PNR_UNIT))
endif

# Floorplan repair times data pins only, because the reset net has no
# buffer tree before placement
export PRE_FLOORPLAN_TCL = $(PNR_REPO)/syn/pnr/reset_exclude.tcl
export POST_FLOORPLAN_TCL = $(PNR_REPO)/syn/pnr/reset_include.tcl
