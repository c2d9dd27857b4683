# registers, queues and interrupts: unit testbench

QUEUE_SEEDS ?= 20

.PHONY: test-queue
test-queue:
	@mkdir -p build/queue
	$(SIM) -f dv/queue/queue.f --top pcp_queue_tb +seed=1 +seeds=$(QUEUE_SEEDS)

TESTS += test-queue
