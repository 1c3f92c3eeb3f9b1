# ASAP7 synthesis of the 256 KiB build for the gate-level checks, otherwise as the 1 MiB build.
export DESIGN_NICKNAME = iny_dcoh_256k
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
export VERILOG_DEFINES = -D INY_ASAP7 -D INY_CACHE_256K
