# ============================================================================
# config.mk : OpenROAD flow configuration for every synthesis run
# ============================================================================
# ATQ_RUN names the run, ATQ_TOP its top module and ATQ_PORTS its port count.
ATQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(ATQ_TOP)
export DESIGN_NICKNAME = $(ATQ_RUN)

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
ATQ_FILE_LISTS := $(addprefix $(ATQ_ROOT)/,$(shell sed -n 's/^-f //p' $(ATQ_ROOT)/rtl/atq.f))

export VERILOG_FILES        = $(addprefix $(ATQ_ROOT)/,$(shell cat $(ATQ_FILE_LISTS)))
export VERILOG_INCLUDE_DIRS = $(ATQ_ROOT)/rtl/include
export VERILOG_DEFINES      = -D ATQ_SRAM_MACROS
export VERILOG_TOP_PARAMS   = N_PORTS $(ATQ_PORTS)
export SDC_FILE             = $(ATQ_ROOT)/syn/atq.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
# The SAT-based share pass ran for over 40 minutes on atq_twin without an end,
# so it is skipped.
export SYNTH_ARGS         = -noabc -noshare

# The plane, the twin unit, the scheduler and the whole switch keep their
# repeated modules, because read_slang elaborates every instance apart and a flat run
# would map all 32 elements of a plane one by one. syn/merge.tcl points the
# copies of equal content at one module and keeps it. The flow's
# SYNTH_HIERARCHICAL mode is not used, because its first coarse pass ignores
# SYNTH_ARGS and so runs the share pass, where the 8-port build stalled.
# atq_dc and atq_rsq take the port index, so each instance is kept apart,
# and their submodules are kept so that they are still mapped once.
ATQ_KEEP_atq_plane := atq_se
ATQ_KEEP_atq_twin  := atq_twin_ingress atq_twin_lookup atq_twin_events
ATQ_KEEP_atq_rsv   := atq_rsv_egress atq_rsv_pick atq_rsv_sched atq_rsv_replica
ATQ_KEEP_atq_top   := atq_ing \
                      atq_rsv atq_rsv_egress atq_rsv_replica atq_rsv_pick atq_rsv_sched \
                      atq_dc atq_dc_fetch atq_dc_hdr atq_dc_link atq_dc_twin \
                      atq_plane atq_se \
                      atq_pmon atq_pmon_link \
                      atq_twin atq_twin_ingress atq_twin_record atq_twin_lookup \
                      atq_flush \
                      atq_rsq atq_rsq_arrive atq_rsq_flow atq_rsq_pick atq_rsq_free \
                      atq_rsq_buf atq_rsq_out \
                      atq_rasm atq_egs \
                      atq_csr atq_csr_port
ifneq ($(ATQ_KEEP_$(ATQ_TOP)),)
export ATQ_KEEP_MODULES       = $(ATQ_KEEP_$(ATQ_TOP))
export SYNTH_CANONICALIZE_TCL = $(ATQ_ROOT)/syn/merge.tcl
endif

# The SECDED position function is unrolled once per call, which exceeds the
# default unroll limit of read_slang.
export SYNTH_SLANG_ARGS   = --unroll-limit=1000000

# ----------------------------------------------------------------------------
# SRAM macros, every geometry that the RAM wrappers can choose
# ----------------------------------------------------------------------------
ATQ_SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
ATQ_MACROS   := $(foreach depth,256 512 1024,$(foreach width,16 32 64,RM_IHPSG13_1P_$(depth)x$(width)_c2_bm_bist)) \
                $(foreach depth,256 512 1024,$(foreach width,16 32,RM_IHPSG13_2P_$(depth)x$(width)_c2_bm_bist))

export ADDITIONAL_LEFS      = $(foreach macro,$(ATQ_MACROS),$(ATQ_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       = $(foreach macro,$(ATQ_MACROS),$(ATQ_SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(ATQ_MACROS),$(ATQ_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach macro,$(ATQ_MACROS),$(ATQ_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(ATQ_MACROS),$(ATQ_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# ----------------------------------------------------------------------------
# Corners, floorplan and timing
# ----------------------------------------------------------------------------
export CORNERS            = slow fast
export CORE_UTILIZATION   = 40

# Hold repair stops 0.1 ns above zero, on top of the 0.1 ns hold uncertainty
# of the SDC. The atq_egs and atq_flush layouts lost at most 0.03 ns of hold
# between the clock tree estimate and the routed extraction, while a 0.2 ns
# margin spent the atq_rasm buffer limit on register paths that already met hold.
export HOLD_SLACK_MARGIN  = 0.1

# The second atq_rasm layout, repaired to this margin, failed hold by up to
# 0.152 ns at SRAM macro inputs once routed, while the register paths of
# atq_egs and atq_flush lost at most 0.03 ns. The macro hold checks carry
# 0.45 ns of uncertainty in the repairs after clock tree synthesis and
# global routing, and the 0.10 ns of the SDC again from detailed routing on.
# The macro hold slack is reported after global routing and at sign-off
# (atq_macro_hold.rpt).
export ATQ_MACRO_HOLD_UNCERTAINTY = 0.45
export PRE_CTS_TCL                = $(ATQ_ROOT)/syn/hold_margin_set.tcl
export POST_GLOBAL_ROUTE_TCL      = $(ATQ_ROOT)/syn/hold_margin_clear.tcl

# The floorplan step removes the buffers of ABC instead of running
# repair_timing. Unbuffered high-fanout nets leave repair_timing with moves
# that cannot help, and it did not finish on atq_pmon in 15 minutes.
export REMOVE_ABC_BUFFERS = 1

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
export PLACE_DENSITY      = 0.60
export PDN_TCL            = $(ATQ_ROOT)/syn/pdn.tcl

# ----------------------------------------------------------------------------
# Routing capacity of the congested units
# ----------------------------------------------------------------------------
# The platform's global route script takes only 5 % of every routing layer
# away from its tracks, against the flow's default of 50 %. Global routing
# then keeps nearly every net on Metal2 and Metal3 (98 % of the atq_rasm
# wire after its first detailed-routing pass), and detailed routing starts
# from tens of thousands of Metal2 shorts and spacing violations. atq_rasm
# cleared them in its second layout, while atq_pmon still had 15,991 after
# its first pass and atq_csr 17,780 after its third. atq_pmon gets the
# flow's default, so that the global router and the routability mode of
# placement see the congestion of its CRC check trees, and a lower placement
# density to spread its cells over the core.
ATQ_ROUTING_ADJUSTMENT ?= 0.50
ATQ_PLACE_DENSITY_atq_pmon := 0.50

export ATQ_ROUTING_ADJUSTMENT
export FASTROUTE_TCL = $(ATQ_ROOT)/syn/fastroute.tcl
ifneq ($(ATQ_PLACE_DENSITY_$(ATQ_TOP)),)
export PLACE_DENSITY          = $(ATQ_PLACE_DENSITY_$(ATQ_TOP))
endif
