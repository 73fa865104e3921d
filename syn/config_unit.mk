# OpenROAD flow settings for one unit alone (make synth-units, and make pnr unit by unit):
# IDN_UNIT names a wrapper of syn/units (bch_encsyn, kes_ibm, chien, corr), IDN_CFG the
# configuration (datacenter or boot). One config and one SDC (idn.sdc) for every unit.
include $(dir $(lastword $(MAKEFILE_LIST)))flow_common.mk

IDN_UNIT ?= kes_ibm
IDN_CFG  ?= datacenter

export DESIGN_NAME           = idn_unit_$(IDN_UNIT)
export DESIGN_NICKNAME       = idn_unit_$(IDN_UNIT)_$(IDN_CFG)
IDN_CFG_NAME_datacenter      = CFG_DATACENTER
IDN_CFG_NAME_boot            = CFG_BOOT
export VERILOG_DEFINES      += -D IDN_UNIT_CFG=$(IDN_CFG_NAME_$(IDN_CFG))
IDN_FILES = $(shell sed -e '/^+incdir/d' -e '/^-/d' $(IDN_ROOT)/rtl/idn_$(IDN_CFG).f)
export VERILOG_FILES         = $(addprefix $(IDN_ROOT)/,$(IDN_FILES)) \
                               $(IDN_ROOT)/syn/units/idn_unit_pkg.sv \
                               $(IDN_ROOT)/syn/units/idn_unit_$(IDN_UNIT).sv
export ABC_CLOCK_PERIOD_IN_PS = 2500
export CORE_UTILIZATION      = 40
export PLACE_DENSITY         = 0.60
