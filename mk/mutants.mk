# Planted-fault runs from the mutant table

.PHONY: mutant-proofs

mutants:
	@echo "mutants: applying each row of dv/mutants/mutants.tsv to a copy of $(RTL)"
	BUILD=$(BUILD) bash dv/mutants/run.sh

# Prove every listed mutant equivalent without running its test
mutant-proofs:
	@echo "mutant-proofs: proving the rows of dv/mutants/equivalent.tsv"
	@mkdir -p $(BUILD)/mutants
	@tail -n +2 dv/mutants/equivalent.tsv | cut -f1 \
	  | BUILD=$(BUILD) xargs -P $${MUTANT_JOBS:-2} -n 1 bash dv/mutants/prove.sh \
	  | tee $(BUILD)/mutants/proofs-only.txt
	@test "$$(grep -c ' PROVED ' $(BUILD)/mutants/proofs-only.txt)" \
	  -eq "$$(tail -n +2 dv/mutants/equivalent.tsv | grep -c .)"
