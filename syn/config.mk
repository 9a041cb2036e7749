export PLATFORM = asap7

# DESIGN_NAME, VERILOG_FILES and the netlist come from the make call
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every shape that the RAM wrappers can choose. The fakeram views have one corner only, so the
# same Liberty serves both corners.
export ADDITIONAL_LEFS = \
	$(PLATFORM_DIR)/lef/fakeram7_64x21.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x25.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x28.lef \
	$(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
	$(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
	$(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = \
	$(LIB_DIR)/fakeram7_64x21.lib \
	$(LIB_DIR)/fakeram7_64x25.lib \
	$(LIB_DIR)/fakeram7_64x28.lib \
	$(LIB_DIR)/fakeram7_64x256.lib \
	$(LIB_DIR)/fakeram7_128x64.lib \
	$(LIB_DIR)/fakeram7_256x32.lib \
	$(LIB_DIR)/fakeram7_256x34.lib \
	$(LIB_DIR)/fakeram7_256x256.lib \
	$(LIB_DIR)/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
