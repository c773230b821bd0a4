PYTESTS += model_galois
model_galois_CMD := $(PYTHON) dv/model/py/check_galois.py --seed 1

PYTESTS += model_chase
model_chase_CMD := $(PYTHON) dv/model/py/chase_check.py --seed 1
