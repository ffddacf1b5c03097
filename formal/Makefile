# Every .sby file here is one proof; each runs all of its tasks, and make
# fails unless every task passes.
FORMAL_BUILD ?= ../build/formal
PROOFS := $(basename $(wildcard *.sby))

.PHONY: all $(PROOFS)

all: $(PROOFS)

$(PROOFS):
	mkdir -p $(FORMAL_BUILD)
	sby -f --prefix $(FORMAL_BUILD)/$@ $@.sby
