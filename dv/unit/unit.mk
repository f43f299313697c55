.PHONY: test-unit
test-unit:
