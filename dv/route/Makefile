# crossbar, slot scheduler and cube map testbenches, reduced build then full build
BENCHES := cube_map slot_sched xbar
BUILDS := reduced full

.PHONY: all $(BUILDS)

all: $(BUILDS)

$(BUILDS):
	set -e; for bench in $(BENCHES); do $(MAKE) -C $$bench BUILD=$@; done
