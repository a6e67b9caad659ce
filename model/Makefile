# Murphi model checks of the feed arbiter (rumur)
BUILD ?= ../build/model
RUMUR ?= rumur
THREADS ?= 2
CC ?= gcc
CFLAGS ?= -O2 -mcx16
MODEL := arbiter_msg.m

# Name and constant overrides of each run that must pass. The queues have
# the RTL's 128 descriptors, and the packet counts are the largest that
# finish well inside five minutes on two threads.
PASS_RUNS := single8 multi5 reset5
QUEUE_SED := -e 's/^  Q: .*/  Q: 128;/'
single8_SED := $(QUEUE_SED) -e 's/^  NP: .*/  NP: 8;/'
multi5_SED := $(QUEUE_SED) -e 's/^  NP: .*/  NP: 5;/' -e 's/^  MAXF: .*/  MAXF: 3;/' \
	-e 's/^  EXPIRE_ANYTIME: .*/  EXPIRE_ANYTIME: true;/'
reset5_SED := $(multi5_SED) -e 's/^  START_KNOWN: .*/  START_KNOWN: false;/'

# runs whose counterexample is expected: buffers smaller than a run
FAIL_RUNS := onebuf twobuf
onebuf_SED := -e 's/^  NP: .*/  NP: 3;/' -e 's/^  Q: .*/  Q: 1;/'
twobuf_SED := -e 's/^  NP: .*/  NP: 4;/' -e 's/^  Q: .*/  Q: 2;/'

.PHONY: all counterexamples clean

all: $(addprefix $(BUILD)/,$(addsuffix .pass,$(PASS_RUNS)))

counterexamples: $(addprefix $(BUILD)/,$(addsuffix .fail,$(FAIL_RUNS)))

$(BUILD)/%.bin: $(MODEL) Makefile
	@mkdir -p $(BUILD)
	sed $($*_SED) $(MODEL) > $(BUILD)/$*.m
	$(RUMUR) --threads $(THREADS) --deadlock-detection stuck --output $(BUILD)/$*.c $(BUILD)/$*.m
	$(CC) $(CFLAGS) -o $@ $(BUILD)/$*.c -lpthread

$(BUILD)/%.pass: $(BUILD)/%.bin
	timeout 300 $< > $(BUILD)/$*.log 2>&1 || { tail -n 40 $(BUILD)/$*.log; exit 1; }
	grep -q "No error found" $(BUILD)/$*.log
	@grep "states," $(BUILD)/$*.log | sed 's/^/$*: /'
	touch $@

$(BUILD)/%.fail: $(BUILD)/%.bin
	@if timeout 300 $< > $(BUILD)/$*.log 2>&1; then echo "$*: expected a counterexample"; exit 1; fi
	grep -q "a single fault lost a packet" $(BUILD)/$*.log
	@echo "$*: counterexample found as expected"
	touch $@

clean:
	rm -rf $(BUILD)
