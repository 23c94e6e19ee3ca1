# Equalizer loop study, sector files and measurements

PYTHON ?= python3
JEQ_PY := dv/jeq/py
JEQ_STUDY_DIR ?= build/jeq/study
JEQ_STUDY_ARGS ?=
JEQ_SECTOR_DIR ?= build/jeq/sectors
JEQ_SECTOR_ARGS ?= --sectors 4
JEQ_DUMP_DIR ?= build/jeq/dumps
JEQ_MEASURE_ARGS ?=

.PHONY: jeq-study jeq-study-full jeq-sectors jeq-measure jeq-measure-check

# Run the loop study, two jobs, under five minutes
jeq-study:
	PYTHONPATH=$(JEQ_PY) $(PYTHON) $(JEQ_PY)/study.py --jobs 2 --out $(JEQ_STUDY_DIR) $(JEQ_STUDY_ARGS)

# Run it with the full counts and the gain sweeps, about an hour
jeq-study-full:
	PYTHONPATH=$(JEQ_PY) $(PYTHON) $(JEQ_PY)/study.py --jobs 2 --full --sweep --out $(JEQ_STUDY_DIR) \
	  $(JEQ_STUDY_ARGS)

# Write sector and truth files for the testbench
jeq-sectors:
	PYTHONPATH=$(JEQ_PY) $(PYTHON) $(JEQ_PY)/sectors.py --out $(JEQ_SECTOR_DIR) $(JEQ_SECTOR_ARGS)

# Measure the testbench's dumps against the truth and the double-precision model
jeq-measure:
	PYTHONPATH=$(JEQ_PY) $(PYTHON) $(JEQ_PY)/measure.py --sectors $(JEQ_SECTOR_DIR) --dumps $(JEQ_DUMP_DIR) \
	  --json $(JEQ_DUMP_DIR)/measure.json $(JEQ_MEASURE_ARGS)

# Measure the fixed-point model's own dumps, to check the measurement
jeq-measure-check: jeq-sectors
	PYTHONPATH=$(JEQ_PY) $(PYTHON) $(JEQ_PY)/measure.py --sectors $(JEQ_SECTOR_DIR) \
	  --dumps build/jeq/model_dumps --model-dumps --json build/jeq/model_dumps/measure.json
