# Equivalence of a mutant with the original RTL, e.g. make -f dv/mutants/eqy/eqy.mk eqy-M11
EQY_IDS := M11
YOSYS_EQUIV_IDS := M16 M30 M33 M46 M48 M57
EQY_JOBS ?= 8

.PHONY: eqy $(addprefix eqy-,$(EQY_IDS) $(YOSYS_EQUIV_IDS))
eqy: $(addprefix eqy-,$(EQY_IDS) $(YOSYS_EQUIV_IDS))

$(addprefix eqy-,$(EQY_IDS)): eqy-%:
	rm -rf build/eqy/$* && mkdir -p build/eqy/$*
	python3 dv/mutants/eqy/mutate.py $* build/eqy/$*
	eqy -f -j $(EQY_JOBS) -d build/eqy/$*/work dv/mutants/eqy/$*.eqy > build/eqy/$*/eqy.log 2>&1 || true
	@tail -3 build/eqy/$*/eqy.log
	@test -f build/eqy/$*/work/PASS && echo "PASS eqy $*: equivalent" \
	  || { echo "FAIL eqy $*: not proved equivalent, see build/eqy/$*/eqy.log"; exit 1; }

$(addprefix eqy-,$(YOSYS_EQUIV_IDS)): eqy-%:
	rm -rf build/eqy/$* && mkdir -p build/eqy/$*
	python3 dv/mutants/eqy/mutate.py $* build/eqy/$*
	TMPDIR=/tmp yosys -q -l build/eqy/$*/equiv.log -s dv/mutants/eqy/$*.ys > /dev/null 2>&1 \
	  && echo "PASS equiv $*: equivalent" \
	  || { tail -5 build/eqy/$*/equiv.log; echo "FAIL equiv $*: not proved equivalent"; exit 1; }
