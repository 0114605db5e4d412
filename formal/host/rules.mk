# ipk_host proof at two rings: unbounded proof and reach check
SBY ?= sby
HOST_FORMAL := $(BUILD)/formal/host
HOST_FORMAL_FILES := rtl/ipk_pkg.sv rtl/top/ipk_host_axil.sv rtl/top/ipk_host.sv formal/host/ipk_host_check.sv

.PHONY: formal-host

FORMAL_TARGETS += formal-host

# Anything but PASS in both tasks, a time-out included, fails the target
formal-host:
	rm -rf $(HOST_FORMAL)
	mkdir -p $(HOST_FORMAL)
	for file in $(HOST_FORMAL_FILES); do echo "$(abspath $$file)"; done > $(HOST_FORMAL)/host.f
	cp formal/host/host.sby $(HOST_FORMAL)/
	cd $(HOST_FORMAL) && $(SBY) -f host.sby > sby.log 2>&1; grep 'DONE' sby.log || true
	grep -q '^PASS' $(HOST_FORMAL)/host_prove/status
	grep -q '^PASS' $(HOST_FORMAL)/host_reach/status
