# Reduced core and core units, included at the end of syn/config.mk.
# CORE_PACKAGE names a copy of rtl/ipk_pkg.sv with fewer words in IpkCfg, written by
# syn/core.mk. The multiplier and the job controller take their widths from the
# package, so for them the package is the only place where the size is set.

# Parts of a unit take the unit's file list
core_part_list_ipk_mul_acc = ipk_mul
core_part_list_ipk_mul_out = ipk_mul
core_part_list_ipk_proto_scalar = ipk_proto
core_part_list_ipk_proto_setup = ipk_proto
ifneq ($(core_part_list_$(SYN_DESIGN)),)
export VERILOG_FILES := $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/$(core_part_list_$(SYN_DESIGN)).f))
endif

ifneq ($(CORE_PACKAGE),)
export VERILOG_FILES := $(patsubst $(REPO_DIR)/rtl/ipk_pkg.sv,$(CORE_PACKAGE),$(VERILOG_FILES))
endif

# The register file and the ALU take their size from their Cfg parameter alone
core_unit_cfg = Cfg {'{num_cores:4,num_rings:16,num_contexts:16,num_key_slots:32,max_words:$(1),rf_entries:$(2),staging_words:256,ucode_depth:1024,axi_addr_width:40,axi_id_width:4,reg_addr_width:16}}

ifeq ($(SYN_TOP),ipk_rf_reduced)
export VERILOG_TOP_PARAMS = $(call core_unit_cfg,2,32)
endif
ifeq ($(SYN_TOP),ipk_alu_reduced)
export VERILOG_TOP_PARAMS = $(call core_unit_cfg,2,32)
endif

# Detailed routing of the register file, the ALU and the accumulator ended its first
# iteration with 36,000 to 67,000 violations at the platform's density and layer settings,
# while global routing used 3% of Metal4. They take the port layers and routing capacities
# of the top-level units, and a lower density target and utilization spread the mux and
# adder trees.
ifneq ($(filter ipk_rf_reduced ipk_alu_reduced ipk_mul_acc_reduced ipk_proto_scalar_reduced ipk_mul_out_reduced \
  ipk_proto_setup_reduced,$(SYN_TOP)),)
export FASTROUTE_TCL    = $(SYN_DIR)/fastroute.tcl
export IO_PLACER_V      = Metal4
export IO_PLACER_H      = Metal5
export PLACE_DENSITY    = 0.45
export CORE_UTILIZATION = 35
endif
