.PHONY: formal formal-mutants

# every proof of dv/formal, one job per core; P=name runs one
formal:
	@dv/formal/run.sh $(BUILD) $(P)

# each proof against its planted faults, applied to copies of rtl/ under $(BUILD)
formal-mutants:
	@dv/formal/run.sh --mutants $(BUILD) $(M)
