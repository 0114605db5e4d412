# AXI4-Lite subordinate rules of the register port, with a reach check
SBY ?= sby
FORMAL_AXI := $(BUILD)/formal_axi

.PHONY: formal-axi

FORMAL_TARGETS += formal-axi

formal-axi:
	rm -rf $(FORMAL_AXI)
	mkdir -p $(FORMAL_AXI)
	for file in rtl/ipk_pkg.sv rtl/top/ipk_host_axil.sv formal/axi/ipk_host_axil_check.sv; do \
	  echo $(abspath .)/$$file; done > $(FORMAL_AXI)/axil.f
	cp formal/axi/axil.sby $(FORMAL_AXI)/
	cd $(FORMAL_AXI) && { $(SBY) -f axil.sby > sby.log 2>&1; grep 'DONE' sby.log || true; }
	for task in prove reach; do grep -q '^PASS' $(FORMAL_AXI)/axil_$$task/status || exit 1; done
