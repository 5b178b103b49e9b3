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
# Parts with wide ports need more pin positions than the die at 40 % utilization has on
# M4 and M5. kul_ime_lane is short of a few positions and only gets a lower utilization.
# The four widest place their pins on M6 and M7 as well, and kul_rec_issue also gets a
# lower utilization. A lower utilization alone would need up to five times the die area,
# and the router then ran out of memory on kul_rec_in at 12 %.
KUL_PIN_UTILIZATION_kul_ime_lane = 36
KUL_PIN_UTILIZATION_kul_rec_issue = 30
ifneq ($(KUL_PIN_UTILIZATION_$(KUL_TOP)),)
export CORE_UTILIZATION = $(KUL_PIN_UTILIZATION_$(KUL_TOP))
endif
ifneq ($(filter kul_rec_in kul_ipe_pred kul_fme_region kul_rec_issue,$(KUL_TOP)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
# Hold is repaired to 25 ps, because routing took up to 13 ps of the margin that the
# repair after clock tree synthesis had left at the fast corner
export HOLD_SLACK_MARGIN = 25

# Unit settings

# kul_nal_stream leaves thousands of M2 end-of-line violations at the pins of its AND-OR
# and OR-AND cells of four and more inputs, so we keep those cells out of it. AOI211 stays
# allowed, because ABC crashes in technology mapping when AOI211 and AOI22 are both left
# out. The platform file assigns the list after this one, so it is restated here.
ifeq ($(KUL_TOP),kul_nal_stream)
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG* \
  AO211* AO22* AO3* OA211* OA22* OA3* AOI22* OAI22*
endif
