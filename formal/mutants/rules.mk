# Equivalence proofs of surviving mutants, each rebuilt from dv/mutants.tsv
EQY ?= eqy
SBY ?= sby
EQUIV := $(BUILD)/equiv
PROOFS := formal/mutants

.PHONY: mutant-proofs mutant-proof-keys-stale mutant-proof-alu-square mutant-proof-mul-older \
  mutant-proof-random-abort mutant-proof-scalar-borrow

mutant-proofs: mutant-proof-keys-stale mutant-proof-alu-square mutant-proof-mul-older \
  mutant-proof-random-abort mutant-proof-scalar-borrow

# Row 5, ipk_keys
mutant-proof-keys-stale:
	rm -rf $(EQUIV)/keys_stale
	$(PROOFS)/mutate 5 $(EQUIV)/keys_stale rtl/common/ipk_ram_1p.sv=$(PROOFS)/ipk_ram_1p_box.sv
	cp $(PROOFS)/keys_stale.eqy $(EQUIV)/keys_stale/
	cd $(EQUIV)/keys_stale && $(EQY) -f -j $(JOBS) keys_stale.eqy > eqy.log 2>&1; \
	  tail -n 3 eqy.log; grep -q 'DONE (PASS, rc=0)' eqy.log

# Row 10, ipk_alu
mutant-proof-alu-square:
	rm -rf $(EQUIV)/alu_square
	$(PROOFS)/mutate 10 $(EQUIV)/alu_square rtl/core/ipk_alu_squarer.sv=$(PROOFS)/ipk_alu_squarer_box.sv
	cp $(PROOFS)/alu_square.eqy $(PROOFS)/ipk_alu_observed.sv $(EQUIV)/alu_square/
	cd $(EQUIV)/alu_square && $(EQY) -f -j $(JOBS) alu_square.eqy > eqy.log 2>&1; \
	  tail -n 3 eqy.log; grep -q 'DONE (PASS, rc=0)' eqy.log

# Row 15, ipk_mul. The lemma runs on the original, and the miter on both copies renamed. The
# reach task must find its cover, so a vacuous miter proof fails.

mutant-proof-mul-older:
	rm -rf $(EQUIV)/mul_older
	$(PROOFS)/mutate 15 $(EQUIV)/mul_older
	cp $(PROOFS)/mul_older.sby $(PROOFS)/ipk_mul_older_lemma.sv $(PROOFS)/ipk_mul_older_check.sv \
	  $(PROOFS)/ipk_mul_older_miter.sv $(PROOFS)/shiftx_zero.v $(PROOFS)/ipk_mul_older_cut.ys $(EQUIV)/mul_older/
	grep -v '/ipk_mul\.sv$$' $(EQUIV)/mul_older/gold.f > $(EQUIV)/mul_older/parts.f
	sed 's/^module ipk_mul$$/module ipk_mul_gold/' rtl/core/ipk_mul.sv > $(EQUIV)/mul_older/ipk_mul_gold.sv
	sed 's/^module ipk_mul$$/module ipk_mul_gate/' $(EQUIV)/mul_older/ipk_mul.sv > $(EQUIV)/mul_older/ipk_mul_gate.sv
	grep -q '^module ipk_mul_gold$$' $(EQUIV)/mul_older/ipk_mul_gold.sv
	grep -q '^module ipk_mul_gate$$' $(EQUIV)/mul_older/ipk_mul_gate.sv
	cd $(EQUIV)/mul_older && $(SBY) -j $(JOBS) -f mul_older.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in lemma miter miter_reach; do grep -q '^PASS' mul_older_$$task/status || exit 1; done

# Row 32, ipk_proto_random. Both copies are renamed so that one miter holds them, and the
# reach task must find its cover, so a vacuous proof fails.
mutant-proof-random-abort:
	rm -rf $(EQUIV)/random_abort
	$(PROOFS)/mutate 32 $(EQUIV)/random_abort
	cp $(PROOFS)/random_abort.sby $(PROOFS)/ipk_proto_random_miter.sv rtl/ipk_pkg.sv $(EQUIV)/random_abort/
	sed 's/^module ipk_proto_random$$/module ipk_proto_random_gold/' rtl/core/ipk_proto_random.sv \
	  > $(EQUIV)/random_abort/ipk_proto_random_gold.sv
	sed 's/^module ipk_proto_random$$/module ipk_proto_random_gate/' $(EQUIV)/random_abort/ipk_proto_random.sv \
	  > $(EQUIV)/random_abort/ipk_proto_random_gate.sv
	grep -q '^module ipk_proto_random_gold$$' $(EQUIV)/random_abort/ipk_proto_random_gold.sv
	grep -q '^module ipk_proto_random_gate$$' $(EQUIV)/random_abort/ipk_proto_random_gate.sv
	cd $(EQUIV)/random_abort && $(SBY) -j $(JOBS) -f random_abort.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' random_abort_$$task/status || exit 1; done

# Row 22, ipk_proto_scalar. Both copies are renamed so that one miter holds them, and the
# reach task must find its cover, so a vacuous proof fails.
mutant-proof-scalar-borrow:
	rm -rf $(EQUIV)/scalar_borrow
	$(PROOFS)/mutate 22 $(EQUIV)/scalar_borrow
	cp $(PROOFS)/scalar_borrow.sby $(PROOFS)/ipk_proto_scalar_miter.sv $(PROOFS)/shiftx_zero.v \
	  rtl/ipk_pkg.sv rtl/core/ipk_proto_derive.sv rtl/core/ipk_proto_setup.sv $(EQUIV)/scalar_borrow/
	sed 's/^module ipk_proto_scalar$$/module ipk_proto_scalar_gold/' rtl/core/ipk_proto_scalar.sv \
	  > $(EQUIV)/scalar_borrow/ipk_proto_scalar_gold.sv
	sed 's/^module ipk_proto_scalar$$/module ipk_proto_scalar_gate/' $(EQUIV)/scalar_borrow/ipk_proto_scalar.sv \
	  > $(EQUIV)/scalar_borrow/ipk_proto_scalar_gate.sv
	grep -q '^module ipk_proto_scalar_gold$$' $(EQUIV)/scalar_borrow/ipk_proto_scalar_gold.sv
	grep -q '^module ipk_proto_scalar_gate$$' $(EQUIV)/scalar_borrow/ipk_proto_scalar_gate.sv
	cd $(EQUIV)/scalar_borrow && $(SBY) -j $(JOBS) -f scalar_borrow.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' scalar_borrow_$$task/status || exit 1; done
