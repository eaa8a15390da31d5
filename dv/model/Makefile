export PYTHONDONTWRITEBYTECODE := 1

.PHONY: test
test:
	python3 -m pytest -q -p no:cacheprovider test_glg_model.py
