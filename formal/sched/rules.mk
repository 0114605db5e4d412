# Dispatcher properties of the scheduler: an unbounded proof and a cover run that shows
# the properties are not vacuous
SBY ?= sby
SCHED_FORMAL := $(BUILD)/formal-sched
SCHED_FORMAL_FILES := rtl/ipk_pkg.sv rtl/top/ipk_sched_dispatch.sv formal/sched/ipk_sched_dispatch_formal.sv

.PHONY: formal-sched

FORMAL_TARGETS += formal-sched

# Anything but PASS in both tasks is a failure
formal-sched:
	rm -rf $(SCHED_FORMAL)
	mkdir -p $(SCHED_FORMAL)
	for file in $(SCHED_FORMAL_FILES); do echo "$(abspath .)/$$file"; done > $(SCHED_FORMAL)/sched.f
	cp formal/sched/sched.sby $(SCHED_FORMAL)/
	cd $(SCHED_FORMAL) && $(SBY) -f sched.sby prove cover > sby.log 2>&1; grep 'DONE' sby.log || true
	grep -q '^PASS' $(SCHED_FORMAL)/sched_prove/status
	grep -q '^PASS' $(SCHED_FORMAL)/sched_cover/status
