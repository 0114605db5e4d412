# ipk_keys proof at two slots and two cores: unbounded proof and reach check
SBY ?= sby
KEYS_FORMAL := $(BUILD)/formal/keys
KEYS_FORMAL_FILES := rtl/ipk_pkg.sv formal/keys/ipk_ram_1p_free.sv rtl/top/ipk_keys_sweep.sv rtl/top/ipk_keys.sv \
  formal/keys/ipk_keys_check.sv

.PHONY: formal-keys

FORMAL_TARGETS += formal-keys

# Anything but PASS in both tasks, a time-out included, fails the target
formal-keys:
	rm -rf $(KEYS_FORMAL)
	mkdir -p $(KEYS_FORMAL)
	for file in $(KEYS_FORMAL_FILES); do echo "$(abspath $$file)"; done > $(KEYS_FORMAL)/keys.f
	cp formal/keys/keys.sby $(KEYS_FORMAL)/
	cd $(KEYS_FORMAL) && $(SBY) -f keys.sby > sby.log 2>&1; grep 'DONE' sby.log || true
	grep -q '^PASS' $(KEYS_FORMAL)/keys_prove/status
	grep -q '^PASS' $(KEYS_FORMAL)/keys_reach/status
