# Test list for the coverage run

# Print one line per test: name, top, files, C sources, seed, plusargs
.PHONY: cov-list
cov-list:
	@$(foreach t,$(TESTS),printf '%s|%s|%s|%s|%s|%s\n' '$(t)' '$($(t)_TOP)' '$(strip $($(t)_FILES))' '$(strip $($(t)_C))' '$(or $($(t)_SEED),1)' '$(strip $($(t)_ARGS))';)
