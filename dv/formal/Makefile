# Formal proofs, one SymbiYosys run per harness folder

PROOFS    ?= ctrl symbols credit chest cuts replay ring reader
BUILD_DIR ?= $(or $(HM_BUILD_ROOT),../../build)/formal
SBY       ?= sby
export TMPDIR := /tmp

.PHONY: all $(PROOFS) clean

all: $(PROOFS)
	@echo "formal: every proof passed ($(PROOFS))"

# Run one proof and fail unless it ends in PASS
$(PROOFS):
	@echo "formal: proving $@"
	@mkdir -p $(BUILD_DIR)
	@cd $@ && $(SBY) -f -d $(abspath $(BUILD_DIR))/$@ $@.sby > $(abspath $(BUILD_DIR))/$@.log 2>&1; \
	  status=$$(tail -n 1 $(abspath $(BUILD_DIR))/$@.log); \
	  echo "formal: $@ $${status##*] }"; \
	  case "$$status" in *"DONE (PASS"*) ;; *) exit 1 ;; esac

clean:
	rm -rf $(BUILD_DIR)
