TOP_TESTS += model-test-jev

JEV_PYTHONPATH := $(ROOT)/dv/jev:$(ROOT)/dv/model

.PHONY: model-test-jev

model-test-jev: export OPENBLAS_NUM_THREADS = 1
model-test-jev: export OMP_NUM_THREADS = 1

# pytest exits 5 when it collects nothing, which fails the recipe as any other non-zero code
model-test-jev:
	cd $(ROOT)/dv/jev && PYTHONDONTWRITEBYTECODE=1 PYTHONPATH=$(JEV_PYTHONPATH) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider test_jev_model.py test_jev_check.py
