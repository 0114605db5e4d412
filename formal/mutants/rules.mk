# Equivalence proofs of surviving mutants, each rebuilt from dv/mutants.tsv
SBY ?= sby
EQUIV := $(BUILD)/equiv
PROOFS := formal/mutants

.PHONY: mutant-proofs mutant-proof-keys-stale mutant-proof-alu-square mutant-proof-mul-older \
  mutant-proof-random-abort mutant-proof-scalar-borrow mutant-proof-chk-compare mutant-proof-scalar-stage

mutant-proofs: mutant-proof-keys-stale mutant-proof-alu-square mutant-proof-mul-older \
  mutant-proof-random-abort mutant-proof-scalar-borrow mutant-proof-chk-compare mutant-proof-scalar-stage

# Row 5, ipk_keys. Both copies are renamed so that one miter holds them, and the reach task
# must find its cover, so a proof of two identical copies fails.
mutant-proof-keys-stale:
	rm -rf $(EQUIV)/keys_stale
	$(PROOFS)/mutate 5 $(EQUIV)/keys_stale
	cp $(PROOFS)/keys_stale.sby $(PROOFS)/ipk_keys_stale_miter.sv $(PROOFS)/ipk_ram_1p_box.sv rtl/ipk_pkg.sv \
	  rtl/top/ipk_keys_sweep.sv $(EQUIV)/keys_stale/
	sed 's/^module ipk_keys$$/module ipk_keys_gold/' rtl/top/ipk_keys.sv > $(EQUIV)/keys_stale/ipk_keys_gold.sv
	sed 's/^module ipk_keys$$/module ipk_keys_gate/' $(EQUIV)/keys_stale/ipk_keys.sv > $(EQUIV)/keys_stale/ipk_keys_gate.sv
	grep -q '^module ipk_keys_gold$$' $(EQUIV)/keys_stale/ipk_keys_gold.sv
	grep -q '^module ipk_keys_gate$$' $(EQUIV)/keys_stale/ipk_keys_gate.sv
	cd $(EQUIV)/keys_stale && $(SBY) -j $(JOBS) -f keys_stale.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' keys_stale_$$task/status || exit 1; done

# Row 10, ipk_alu. Both copies are renamed so that one miter holds them, and the reach task
# must find its cover, so a proof of two identical copies fails.
mutant-proof-alu-square:
	rm -rf $(EQUIV)/alu_square
	$(PROOFS)/mutate 10 $(EQUIV)/alu_square
	cp $(PROOFS)/alu_square.sby $(PROOFS)/ipk_alu_square_miter.sv $(PROOFS)/ipk_alu_squarer_box.sv rtl/ipk_pkg.sv \
	  rtl/core/ipk_alu_setup.sv rtl/core/ipk_alu_fold.sv rtl/core/ipk_alu_fold_narrow.sv $(EQUIV)/alu_square/
	sed 's/^module ipk_alu$$/module ipk_alu_gold/' rtl/core/ipk_alu.sv > $(EQUIV)/alu_square/ipk_alu_gold.sv
	sed 's/^module ipk_alu$$/module ipk_alu_gate/' $(EQUIV)/alu_square/ipk_alu.sv > $(EQUIV)/alu_square/ipk_alu_gate.sv
	grep -q '^module ipk_alu_gold$$' $(EQUIV)/alu_square/ipk_alu_gold.sv
	grep -q '^module ipk_alu_gate$$' $(EQUIV)/alu_square/ipk_alu_gate.sv
	cd $(EQUIV)/alu_square && $(SBY) -j $(JOBS) -f alu_square.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' alu_square_$$task/status || exit 1; done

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

# Row 43, ipk_chk. Both copies are renamed so that one miter holds them, and the reach task
# must find its cover, so a proof of two identical copies fails.
mutant-proof-chk-compare:
	rm -rf $(EQUIV)/chk_compare
	$(PROOFS)/mutate 43 $(EQUIV)/chk_compare
	cp $(PROOFS)/chk_compare.sby $(PROOFS)/ipk_chk_compare_miter.sv rtl/ipk_pkg.sv $(EQUIV)/chk_compare/
	sed 's/^module ipk_chk$$/module ipk_chk_gold/' rtl/core/ipk_chk.sv > $(EQUIV)/chk_compare/ipk_chk_gold.sv
	sed 's/^module ipk_chk$$/module ipk_chk_gate/' $(EQUIV)/chk_compare/ipk_chk.sv > $(EQUIV)/chk_compare/ipk_chk_gate.sv
	grep -q '^module ipk_chk_gold$$' $(EQUIV)/chk_compare/ipk_chk_gold.sv
	grep -q '^module ipk_chk_gate$$' $(EQUIV)/chk_compare/ipk_chk_gate.sv
	cd $(EQUIV)/chk_compare && $(SBY) -j $(JOBS) -f chk_compare.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' chk_compare_$$task/status || exit 1; done

# Row 40, ipk_proto_scalar with the set-up bus free. Both copies are renamed so that one miter
# holds them, and the reach task must find its cover, so a proof of two identical copies fails.
mutant-proof-scalar-stage:
	rm -rf $(EQUIV)/scalar_stage
	$(PROOFS)/mutate 40 $(EQUIV)/scalar_stage
	cp $(PROOFS)/scalar_stage.sby $(PROOFS)/ipk_proto_scalar_stage_miter.sv $(PROOFS)/shiftx_zero.v \
	  rtl/ipk_pkg.sv $(EQUIV)/scalar_stage/
	sed 's/^module ipk_proto_scalar$$/module ipk_proto_scalar_gold/' rtl/core/ipk_proto_scalar.sv \
	  > $(EQUIV)/scalar_stage/ipk_proto_scalar_gold.sv
	sed 's/^module ipk_proto_scalar$$/module ipk_proto_scalar_gate/' $(EQUIV)/scalar_stage/ipk_proto_scalar.sv \
	  > $(EQUIV)/scalar_stage/ipk_proto_scalar_gate.sv
	grep -q '^module ipk_proto_scalar_gold$$' $(EQUIV)/scalar_stage/ipk_proto_scalar_gold.sv
	grep -q '^module ipk_proto_scalar_gate$$' $(EQUIV)/scalar_stage/ipk_proto_scalar_gate.sv
	cd $(EQUIV)/scalar_stage && $(SBY) -j $(JOBS) -f scalar_stage.sby > sby.log 2>&1; \
	  grep 'DONE' sby.log; \
	  for task in miter reach; do grep -q '^PASS' scalar_stage_$$task/status || exit 1; done
