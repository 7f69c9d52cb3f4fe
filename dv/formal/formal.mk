# =============================================================================
# formal.mk
# Proofs at small sizes
# =============================================================================

# One SymbiYosys job per unit, dv/formal/ccd_NAME.sby. A job passes only when
# every task in it ends as it expects: a proof proved, a bounded check clean
# to its depth, and a reach check failing within its depth. A task that ends
# otherwise, crashes or runs past the time limit fails the target.
FORMAL_PROOFS     := fifo axis_slice calendar packer tenant_select tenant_sched
FORMAL_TIME       := 1200
FORMAL_TASK_JOBS  := 2
REQUIRED_TOOLS    += sby yosys yosys-abc

# Reduced sizes of each job that needs them, written into a copy of the package
FORMAL_SIZES.calendar     := TCONTS=4 TENANTS=2 TCONT_W=2 TENANT_W=1 TAG_W=7 BUCKET_SHIFT=1 \
  BUCKETS=4 BUCKET_IDX_W=2 SPANS=2 SPAN_IDX_W=1 BLOCKS=4 BLOCK_IDX_W=2
FORMAL_SIZES.packer       := TCONTS=4 TCONT_W=2 ONUS=32 ONU_W=5 PLACEMENTS=1 PLACE_W=1
FORMAL_SIZES.tenant_sched := TENANTS=2 TENANT_W=1

# The calendar lists to a greater depth, outside CI because of its run time
FORMAL_DEEP_TIME := 3600

.PHONY: formal-deep
formal-deep:
	@rm -rf build/formal/calendar_deep
	@$(MAKE) --no-print-directory build/formal/calendar_deep/result FORMAL_TIME=$(FORMAL_DEEP_TIME)
	@result=$$(cat build/formal/calendar_deep/result 2> /dev/null || echo "FAIL no result"); \
	echo "calendar_deep: $$result"; \
	case $$result in PASS*) ;; *) exit 1 ;; esac

# The top-level test in the second simulator is part of this target, and runs
# beside the proofs
.PHONY: formal formal-proofs
formal: test-sim2 formal-proofs

formal-proofs:
	@rm -rf build/formal
	@$(MAKE) --no-print-directory -k $(FORMAL_PROOFS:%=build/formal/%/result); \
	passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat build/formal/$$proof/result 2> /dev/null || echo "FAIL no result"); \
	  echo "$$proof: $$result"; \
	  case $$result in PASS*) passed=$$((passed + 1)) ;; *) failed=$$((failed + 1)) ;; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

build/formal/sizes/%/ccd_pkg.sv: rtl/ccd_pkg.sv
	@mkdir -p $(@D)
	@cp $< $@.tmp
	@for size in $(FORMAL_SIZES.$*); do \
	  name=$${size%=*}; value=$${size#*=}; \
	  grep -qE "localparam int unsigned $$name +=" $@.tmp || \
	    { echo "ERROR: $$name is not a size of $<"; rm -f $@.tmp; exit 1; }; \
	  sed -i -E "s/(localparam int unsigned $$name +=) [0-9]+;/\1 $$value;/" $@.tmp; \
	done
	@mv $@.tmp $@

build/formal/calendar/result: build/formal/sizes/calendar/ccd_pkg.sv
build/formal/calendar_deep/result: build/formal/sizes/calendar/ccd_pkg.sv
build/formal/packer/result: build/formal/sizes/packer/ccd_pkg.sv
build/formal/tenant_sched/result: build/formal/sizes/tenant_sched/ccd_pkg.sv

build/formal/%/result: FORCE
	@rm -rf build/formal/$*
	@mkdir -p build/formal/$*
	@tasks=$$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^ *$$/d;p}' dv/formal/ccd_$*.sby | wc -l); \
	((tasks > 0)) || tasks=1; \
	timeout $(FORMAL_TIME) sby -f -j $(FORMAL_TASK_JOBS) --prefix build/formal/$*/run \
	  dv/formal/ccd_$*.sby > build/formal/$*/sby.log 2>&1; \
	code=$$?; \
	ended=$$(grep -cE 'DONE \((PASS|FAIL), rc=0\)' build/formal/$*/sby.log); \
	if ((code != 0)); then \
	  verdict="FAIL exit code $$code (see build/formal/$*/sby.log)"; \
	elif ((ended != tasks)); then \
	  verdict="FAIL $$ended of $$tasks tasks as expected (see build/formal/$*/sby.log)"; \
	else \
	  verdict="PASS $$ended of $$tasks tasks as expected"; \
	fi; \
	echo "$$verdict" > build/formal/$*/result
