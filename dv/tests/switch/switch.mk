SWITCH_BUILD := $(BUILD)/switch
SWITCH_BIN := $(SWITCH_BUILD)/prs_switch
SWITCH_SEEDS ?= 1 2 3 4
SWITCH_FRAMES ?= 251
SWITCH_OPTS ?=
SWITCH_PARALLEL ?= 4

SWITCH_CPP := $(wildcard dv/tb/*.cpp) $(wildcard dv/model/prs_model*.cpp) dv/tests/e2e/e2e_bench.cpp \
  $(wildcard dv/tests/switch/*.cpp)
SWITCH_HEADERS := $(wildcard dv/tb/*.h) $(wildcard dv/model/*.h) include/prs_regs.h dv/tests/e2e/e2e_bench.h
# the harness, model and bench objects are the end-to-end build's, made under its lock
SWITCH_OWN_CPP := $(wildcard dv/tests/switch/*.cpp)
SWITCH_OBJS := $(patsubst %.cpp,$(E2E_BUILD)/o/%.o,$(filter-out $(SWITCH_OWN_CPP) $(PRS_MODEL_SOURCES),$(SWITCH_CPP))) \
  $(patsubst %.cpp,$(SWITCH_BUILD)/o/%.o,$(SWITCH_OWN_CPP))
SWITCH_INCLUDES := -I$(CURDIR)/dv/model -I$(CURDIR)/include -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/tests/e2e

$(SWITCH_BUILD)/o/%.o: %.cpp $(SWITCH_HEADERS) $(VTOP_STAMP)
	mkdir -p $(dir $@)
	$(CXX) $(VTOP_CXXFLAGS) $(SWITCH_INCLUDES) -c -o $@ $<

$(SWITCH_BIN): $(SWITCH_OBJS) $(PRS_MODEL_LIB) $(VTOP_STAMP)
	$(CXX) -o $@ $(SWITCH_OBJS) $(PRS_MODEL_LIB) $(VTOP_LIBS) $(VTOP_LDLIBS)

.PHONY: build-switch test-switch-short switching

build-switch:
	$(VTOP_ONCE)
	mkdir -p $(SWITCH_BUILD) $(E2E_BUILD)
	flock $(E2E_BUILD).lock $(MAKE) --no-print-directory $(SWITCH_BIN)

test-switch-short: build-switch
	timeout 900 $(SWITCH_BIN) --seed 2 --frames 9 --rotate --abort-rate 0.15

# the requirements' 1,000 frames, split over seeds that run side by side; each log ends with its figure line
switching: build-switch
	mkdir -p $(SWITCH_BUILD)/logs
	rm -f $(SWITCH_BUILD)/logs/seed*.log
	printf '%s\n' $(SWITCH_SEEDS) | xargs -P $(SWITCH_PARALLEL) -I{} sh -c 'timeout 10800 $(SWITCH_BIN) --seed {} \
	  --frames $(SWITCH_FRAMES) $(SWITCH_OPTS) > $(SWITCH_BUILD)/logs/seed{}.log 2>&1; \
	  echo "seed {} exit $$?" >> $(SWITCH_BUILD)/logs/seed{}.log'
	grep -h -E '^FAIL|^switching: frames|exit' $(SWITCH_BUILD)/logs/seed*.log
	grep -h '^switching: frames' $(SWITCH_BUILD)/logs/seed*.log | tr -d ',()' | awk \
	  '{ for (i = 2; i < NF; i++) if ($$(i + 1) ~ /^[0-9]+$$/) t[$$i] += $$(i + 1) } \
	  END { printf "switching, all seeds: frames %d, commits %d (switches %d), rejections %d (busy %d, pending %d, crc %d, range %d, frame %d, replaced %d), aborts %d (framing %d, ecc %d), lost %d, mismatches %d, failed checks %d\n", \
	  t["frames"], t["commits"], t["switches"], t["rejections"], t["busy"], t["pending"], t["crc"], t["range"], \
	  t["frame"], t["replaced"], t["aborts"], t["framing"], t["ecc"], t["lost"], t["mismatches"], t["checks"] }'
	test $$(grep -l '^switching: frames' $(SWITCH_BUILD)/logs/seed*.log | wc -l) -eq $(words $(SWITCH_SEEDS))
	! grep -q -E 'exit [^0]' $(SWITCH_BUILD)/logs/seed*.log

TEST_TARGETS += test-switch-short
