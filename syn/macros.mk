# =============================================================================
# macros.mk : RAM macros of the ASAP7 platform used by the RAM wrappers
# =============================================================================

ASAP7_DIR  = $(FLOW_HOME)/platforms/asap7

RAM_MACROS = fakeram7_2048x39 \
             fakeram7_256x32 \
             fakeram_256x64 \
             fakeram_512x8 \
             fakeregfile_128x64

RAM_MACRO_LEFS = $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
RAM_MACRO_LIBS = $(foreach macro,$(RAM_MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
