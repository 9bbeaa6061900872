TESTS += test-damage
LONG_TESTS += damage damage-bus damage-bus-region

# The directed cases, the back end watchdog, three failing-region cases and one noise-damaged
# copy of each clean stream, every miss and model difference a failure
test-damage:
	@dv/damage/run.sh $(BUILD)/damage --count 12 --directed --watchdog --region-short --strict

# Twenty damaged streams with the directed and watchdog cases
LONG_TESTS += test-damage-20
test-damage-20:
	@dv/damage/run.sh $(BUILD)/damage --count 20 --directed --watchdog --strict

# The 2,000-stream run, sharded over the machine's cores, with the interlaced sources counted apart
DAMAGE_JOBS ?= $(shell nproc)
DAMAGE_COUNT ?= 2000
DAMAGE_INTERLACED ?= 170
damage:
	@JOBS=$(DAMAGE_JOBS) dv/damage/run.sh $(BUILD)/damage-long --count $(DAMAGE_COUNT) \
		--interlaced $(DAMAGE_INTERLACED)

# SLVERR and DECERR on every memory client of one of three decoding contexts
damage-bus:
	@JOBS=$(DAMAGE_JOBS) dv/damage/run.sh $(BUILD)/damage-bus --count 0 --buserr --watchdog --strict

# Failing memory regions on every memory client of one of three decoding contexts, four runs each
damage-bus-region:
	@JOBS=$(DAMAGE_JOBS) dv/damage/run.sh $(BUILD)/damage-bus-region --count 0 --region --strict
