# Planted-fault runs from the mutant table

mutants:
	@echo "mutants: applying each row of dv/mutants/mutants.tsv to a copy of $(RTL)"
	BUILD=$(BUILD) bash dv/mutants/run.sh
