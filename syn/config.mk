# OpenROAD flow configuration, one unit or the whole encoder, set up by scripts/synth.sh
export PLATFORM = asap7
export DESIGN_NAME = $(KUL_TOP)
export DESIGN_NICKNAME = $(KUL_TOP)
export VERILOG_FILES = $(KUL_FILES)
export SDC_FILE = $(KUL_SYN_DIR)/constraint.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
# The two tops skip the SAT-based resource sharing, which had not finished after 35
# minutes on the flattened frame encoder
export SYNTH_ARGS = -noabc $(if $(filter kul_enc_top kul_enc_intra_top,$(KUL_TOP)),-noshare)
# The SAD tree's nested loops pass slang's default limit of 4000 unrolled iterations
export SYNTH_SLANG_ARGS = --unroll-limit=65536
export VERILOG_DEFINES = -D KUL_FAKERAM
export ADDER_MAP_FILE =

# RAM macros used by kul_ram_sp and kul_ram_1r1w
KUL_MACROS = fakeram_256x128 fakeram_256x64 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_64x256 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(KUL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KUL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement, used only when a unit is taken through layout
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# The router left kul_nal_stream with about 1,200 line-end and spacing violations on M2
# and M3 while global routing had no overflow. Placement had packed its cells at the
# target density against the two edges that hold its pins, so we pad each cell by one
# site there to spread the rows and leave room for the pin access.
ifeq ($(KUL_TOP),kul_nal_stream)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
endif
