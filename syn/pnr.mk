# Unit layouts for ASAP7

QPS_BUILD ?= storage
QPS_UNIT ?= qps_buffer
QPS_PORT ?=
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Unit, build and port
export DESIGN_NAME = $(QPS_UNIT)
export DESIGN_NICKNAME = $(QPS_UNIT)_$(QPS_BUILD)$(if $(QPS_PORT),_port$(QPS_PORT))
export SDC_FILE = $(QPS_ROOT)/syn/pnr_constraint.sdc

# Pick the build's configuration struct and, for per-port units, the port,
# because the flow elaborates the unit alone from its parameter defaults
QPS_CFG_storage = qps_pkg::QPS_CFG_STORAGE
QPS_CFG_accel = qps_pkg::QPS_CFG_ACCEL
export VERILOG_TOP_PARAMS = CFG $(QPS_CFG_$(QPS_BUILD)) $(if $(QPS_PORT),PORT $(QPS_PORT))

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Repair hold to 20 ps above zero, because the estimate that the repair uses
# before detailed routing came out 0.1 ps short of the routed result on an
# input of the upstream routing unit
export HOLD_SLACK_MARGIN ?= 20

# Skip the flow's timing reports after each step, because on the larger units
# they take longer than the step itself. The routed unit is reported at both
# corners by pnr_report.tcl.
export SKIP_REPORT_METRICS ?= 1
