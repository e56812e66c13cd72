# OpenROAD flow configuration for one unit

# Unit from mk/syn.mk
export PLATFORM         = asap7
export DESIGN_NAME      = $(SX_PNR_TOP)
export DESIGN_NICKNAME  = $(SX_PNR_NICKNAME)

# Sources
export VERILOG_FILES      = $(SX_PNR_SOURCES)
export VERILOG_DEFINES    = -D SX_ASAP7_MACROS
export SDC_FILE           = $(SX_SYN_DIR)/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The flow counts constant tables against this limit although they map to
# gates. make synth refuses a written array past 4,096 bits that is not on a
# macro, so the limit here is raised to admit the tables. The largest one, in
# the layer sequencer, holds 81,920 bits.
export SYNTH_MEMORY_MAX_BITS = 262144

# Leave the adders to the generic mapping
export ADDER_MAP_FILE =

# RAM macros behind sx_ram_1r1w and sx_ram_1rw
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 35
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# Let detailed placement move a cell up to 200 um. Under the default limit,
# 18 cells next to the macros of sx_rate_recovery found no legal site
# (DPL-0036).
export DETAIL_PLACEMENT_ARGS = -max_displacement {200 200}

# LLR intake bit-plane part
# The core is made larger and the cells spread thinner than the shared
# setting gives, because the first run at 35 % utilization still had 295
# violations in the third iteration of detailed routing after 2 h 32 min.
# The row gather reads across every slot of a chunk, so its nets are long and
# crowd the routing over the store.
ifeq ($(SX_PNR_NICKNAME),sx_llr_intake_part)
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.40
endif

# Layer-order ROM
# The core is made larger and the cells spread thinner than the shared
# setting gives, as for the intake part, because the first run at 34 %
# utilization left 28,749 violations after the first iteration of detailed
# routing. The ROM's mux trees gather bits from across the whole table, so
# their nets crowd the routing.
ifeq ($(SX_PNR_NICKNAME),sx_layer_rom)
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.40
endif

# Lookaside front part
# The first attempt, at the shared settings, ended global routing 2.14 ps
# short of setup at WC on the port-to-port pass-through from apb_paddr to
# core_pwdata. Repair runs with a setup margin of 50 ps to leave room for the
# parasitics of detailed routing, and the lower utilization gives the router
# more room.
ifeq ($(SX_PNR_NICKNAME),sx_lookaside_front_part)
export CORE_UTILIZATION   = 30
export GPL_TIMING_DRIVEN  = 1
export SETUP_SLACK_MARGIN = 50
export TNS_END_PERCENT    = 100
endif

# Lookaside result writer part
# The result stream ports drive the write data of the beat-buffer macros and
# the completion slots through the packer, so the buffer limit is raised as in
# the whole LLR reader in case the hold repair is large. The 8 macros of the
# beat buffer are placed by hand in rows of five and three, because the
# macro placer set them along three edges of the die with their pins toward
# the edges.
ifeq ($(SX_PNR_NICKNAME),sx_out_dma_part)
export SX_MAX_BUFFER_PERCENT := 50
export PRE_CTS_TCL          := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export MACRO_PLACEMENT_TCL   = $(SX_SYN_DIR)/pnr_macro_rows.tcl
export SX_MACRO_COLUMNS      = 5
export SX_MACRO_CHANNEL      = 12
endif

# Soft-buffer DMA part
# The 24 macros of the slot buffer are placed by hand in a block of three
# rows of eight, one row per RAM row, with 12 um channels for the cells at
# their pins (syn/pnr_macro_rows.tcl). The macro placer had set 13 of them in
# a row along the die edge with their clock pins next to the edge, where
# detailed placement in clock tree synthesis found no site for 4 leaf clock
# buffers (DPL-0036). The die is made larger than the shared setting gives,
# to leave room around the block. The hold-buffer limit is raised as in the
# whole LLR reader, because the second attempt stopped at it. Hold repair
# keeps a 30 ps margin, because the routed third attempt ended 6.6 ps short
# of hold at BC on the registered read enable and the read-data register
# into the slot macros, whose clock pins sit about 20 ps later in the tree.
ifeq ($(SX_PNR_NICKNAME),sx_sb_dma_part)
export CORE_UTILIZATION      = 25
export HOLD_SLACK_MARGIN     = 30
export MACRO_PLACEMENT_TCL   = $(SX_SYN_DIR)/pnr_macro_rows.tcl
export SX_MACRO_COLUMNS      = 8
export SX_MACRO_CHANNEL      = 12
export SX_MAX_BUFFER_PERCENT := 50
export PRE_CTS_TCL          := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
endif

# Store macro group part
# The 10 macros of the group are placed by hand in two rows of five, one row
# per RAM row, because the macro placer spread the 126 macros of the whole
# bank part over its die. The die is made larger than the shared setting
# gives, so that the part's 2,600 ports take about half of its pin slots.
# Hold repair keeps a 30 ps margin, because the first attempt ended 11.6 ps
# short of hold at BC after routing, on a scatter test-data register into the
# write data of a macro.
ifeq ($(SX_PNR_NICKNAME),sx_store_group_part)
export CORE_UTILIZATION    = 25
export HOLD_SLACK_MARGIN   = 30
export MACRO_PLACEMENT_TCL = $(SX_SYN_DIR)/pnr_macro_rows.tcl
export SX_MACRO_COLUMNS    = 5
export SX_MACRO_CHANNEL    = 12
endif

# Lookaside LLR reader, whole
# The 16 macros of the beat buffer are placed by hand in two rows of eight,
# one row per RAM row, with 12 um channels for the cells at their pins,
# because with the macro placer's placement detailed placement in clock tree
# synthesis found no site for a clock buffer (DPL-0036). The die is made
# larger than the shared setting gives, to leave room around the block. The
# read data ports drive the write data of the macros directly, and an earlier
# layout of the reader with a smaller job queue needed about 4,700 hold
# buffers after clock tree synthesis, more than the 20 % of the instances
# that repair_timing adds by default, so the hook below raises the limit in
# the clock-tree and global-route repairs.
ifeq ($(SX_PNR_NICKNAME),sx_intake_dma)
export CORE_UTILIZATION      = 25
export MACRO_PLACEMENT_TCL   = $(SX_SYN_DIR)/pnr_macro_rows.tcl
export SX_MACRO_COLUMNS      = 8
export SX_MACRO_CHANNEL      = 12
export SX_MAX_BUFFER_PERCENT := 50
export PRE_CTS_TCL          := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
endif

# Layer sequencer stream part
# The part holds the sequencer's own logic, so the layer-order ROM, the
# base-graph ROM, the layer walk and the column read stream, which are laid
# out elsewhere, are read as black boxes and brought out to ports by
# syn/pnr_module_ports.tcl.
ifeq ($(SX_PNR_NICKNAME),sx_seq_stream_part)
export SYNTH_BLACKBOXES       = sx_layer_rom sx_bg_rom sx_seq_walk sx_seq_edges
export SYNTH_CANONICALIZE_TCL = $(SX_SYN_DIR)/pnr_module_ports.tcl
endif

# Output check part
# The part holds the output unit's own logic, so the gather, the payload
# buffer, the packer and the queues, which are laid out elsewhere, are read as
# black boxes and brought out to ports by syn/pnr_module_ports.tcl. The
# sender stays in the part, because the front end cannot read a black box
# with an interface port. The die is made larger than the shared setting
# gives, because the part keeps about 2,000 port bits, mostly the payload
# buffer's data and the queue entries.
ifeq ($(SX_PNR_NICKNAME),sx_out_check_part)
export SYNTH_BLACKBOXES       = sx_out_gather sx_ram_1r1w sx_out_pack sx_fifo
export SYNTH_CANONICALIZE_TCL = $(SX_SYN_DIR)/pnr_module_ports.tcl
export CORE_UTILIZATION       = 25
endif

# Node-processor Q RAM part
# The 16 macros of the Q RAM and sign-store slices are placed by hand in two
# rows of eight, with 12 um channels for the cells at their pins
# (syn/pnr_macro_rows.tcl). A first attempt held these slices and a check-store
# slice in one part, whose macro placer spread the 22 macros of two sizes over
# the die. After global routing it was 151 ps short of hold on the Q RAM
# write data from the lane registers, with hold repair stalled at the default
# buffer limit, and the router then stopped (GRT-0183). Hold repair therefore
# keeps a 30 ps margin, and the buffer limit is raised as in the whole LLR
# reader.
ifeq ($(SX_PNR_NICKNAME),sx_np_qram_part)
export HOLD_SLACK_MARGIN     = 30
export MACRO_PLACEMENT_TCL   = $(SX_SYN_DIR)/pnr_macro_rows.tcl
export SX_MACRO_COLUMNS      = 8
export SX_MACRO_CHANNEL      = 12
export SX_MAX_BUFFER_PERCENT := 50
export PRE_CTS_TCL          := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
endif

# Node-processor check-store part
# The check-store slice was split from the Q RAM part for the reasons given
# there. Hold repair keeps the same 30 ps margin and buffer limit, because
# the first attempt's hold shortfall lay on RAM write data from the lane
# registers, which this part holds too.
ifeq ($(SX_PNR_NICKNAME),sx_np_check_part)
export HOLD_SLACK_MARGIN     = 30
export SX_MAX_BUFFER_PERCENT := 50
export PRE_CTS_TCL          := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
export PRE_GLOBAL_ROUTE_TCL := $(SX_SYN_DIR)/pnr_buffer_limit.tcl
endif

# Store bit-plane part
# The die is made larger than the shared setting gives, so that the part's
# 2,062 port bits take about half of its pin slots, as in the macro group
# part.
ifeq ($(SX_PNR_NICKNAME),sx_store_plane_part)
export CORE_UTILIZATION = 25
endif

# Shift network bit-plane part
# The core is made larger and the cells spread thinner than the shared
# setting gives, before the first run, because the level legs of the network
# reach up to 272 lanes across the part, so its nets are long and crowd the
# routing as the row gather of the intake part and the mux trees of the
# layer-order ROM did.
ifeq ($(SX_PNR_NICKNAME),sx_shift_plane_part)
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.40
endif
