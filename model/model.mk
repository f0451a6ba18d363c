# Murphi models of the line order and the tag pipeline

MODEL_BUILD := build/model
MODEL_NAMES := slc_msg slc_pipe
MODEL_SHARED := model/slc_tables.m model/slc_rules.m

.PHONY: model $(MODEL_NAMES:%=model-%)
model: $(MODEL_NAMES:%=model-%)

# Compose a model from its own part and the shared parts it includes.
# Traditional mode passes the apostrophes in Murphi comments through untouched, and -P drops
# the line markers that rumur cannot read.
$(MODEL_NAMES:%=$(MODEL_BUILD)/%.m): $(MODEL_BUILD)/%.m: model/%.m $(MODEL_SHARED)
	@mkdir -p $(MODEL_BUILD)
	$(CC) -E -P -undef -nostdinc -traditional-cpp -x c -o $@ $<

# Check one model, keeping its log in the build folder
$(MODEL_NAMES:%=model-%): model-%: $(MODEL_BUILD)/%.m
	@command -v rumur >/dev/null || { echo "model: rumur not found, install the Debian package rumur"; exit 1; }
	@echo "model: checking $*"
	rumur --deadlock-detection stuck --pack-state off --output $(MODEL_BUILD)/$*.c $<
	$(CC) -O2 -mcx16 -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@timeout 600 $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1 || { tail -n 60 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -A4 "No error found" $(MODEL_BUILD)/$*.log
