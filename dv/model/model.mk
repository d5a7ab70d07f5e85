MODEL_MEASURE := dv/model/measure

.PHONY: test-model-arrival test-model-detect-32 test-model-detect-64 test-model-detect-128 \
  test-model-false-alarm test-model-capture test-model-loss-qpsk test-model-loss-8psk \
  test-model-slips test-model-bias test-model-bound test-model-strong model-full model-fine-freq \
  model-capture-limit model-handoff model-loss-budget model-detect-bound model-handoff-split \
  model-hold model-hold-tight model-hold-margin

test-model-arrival:
	$(PYTHON) $(MODEL_MEASURE)/arrival_time.py
test-model-detect-32:
	$(PYTHON) $(MODEL_MEASURE)/detection.py --preambles 32
test-model-detect-64:
	$(PYTHON) $(MODEL_MEASURE)/detection.py --preambles 64
test-model-detect-128:
	$(PYTHON) $(MODEL_MEASURE)/detection.py --preambles 128
test-model-false-alarm:
	$(PYTHON) $(MODEL_MEASURE)/false_alarm.py
test-model-capture:
	$(PYTHON) $(MODEL_MEASURE)/capture.py
test-model-loss-qpsk:
	$(PYTHON) $(MODEL_MEASURE)/impl_loss.py --modulation qpsk
test-model-loss-8psk:
	$(PYTHON) $(MODEL_MEASURE)/impl_loss.py --modulation 8psk
test-model-slips:
	$(PYTHON) $(MODEL_MEASURE)/slips.py
test-model-bias:
	$(PYTHON) $(MODEL_MEASURE)/derivative_bias.py
test-model-bound:
	$(PYTHON) $(MODEL_MEASURE)/soft_bound.py
test-model-strong:
	$(PYTHON) $(MODEL_MEASURE)/strong.py

# complete figures, outside CI
model-full:
	$(PYTHON) $(MODEL_MEASURE)/run_all.py --full
model-fine-freq:
	$(PYTHON) $(MODEL_MEASURE)/fine_freq.py
model-capture-limit:
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 --spread --bursts 4000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 40:3 --spread --bursts 4000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 48:3 --spread --bursts 4000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 56:3 --spread --bursts 4000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 64:3 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 128:3 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:10 --spread --bursts 4000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 40:10 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 48:10 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 56:10 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 64:10 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 128:10 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:20 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 40:20 --spread --bursts 2000
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 --offsets 2.5 -2.5 --spread --bursts 2500 --seed 1001
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 --offsets 2.5 -2.5 --spread --bursts 2500 --seed 1002
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 --offsets 2.5 -2.5 --spread --bursts 2500 --seed 1003
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 --offsets 2.5 -2.5 --spread --bursts 2500 --seed 1004
	$(PYTHON) $(MODEL_MEASURE)/capture.py --cases 32:3 40:3 48:3 56:3 64:3 128:3 --uniform 2 --payload 128 \
	  --spread --bursts 4000
model-handoff:
	$(PYTHON) $(MODEL_MEASURE)/handoff.py
model-loss-budget:
	$(PYTHON) $(MODEL_MEASURE)/loss_budget.py --modulation 8psk --bursts 400
	$(PYTHON) $(MODEL_MEASURE)/loss_budget.py --modulation qpsk --bursts 400
	$(PYTHON) $(MODEL_MEASURE)/loss_budget.py --modulation qpsk --esn0 3 --freq 0 0.01 -0.01 0.02 -0.02 \
	  --echo 0 --payload 256 --bursts 400 --seed 51 --cases model rounded timing carrier frequency equalizer
	$(PYTHON) $(MODEL_MEASURE)/loss_budget.py --modulation qpsk --esn0 3 --freq 0 0.01 -0.01 0.02 -0.02 \
	  --echo 0 --payload 256 --bursts 400 --seed 51 --cases frequency --frequency-error 0.054
model-detect-bound:
	$(PYTHON) $(MODEL_MEASURE)/detection_bound.py
	$(PYTHON) $(MODEL_MEASURE)/detection_bound.py --halfway
model-handoff-split:
	$(PYTHON) $(MODEL_MEASURE)/handoff_split.py
model-hold:
	$(PYTHON) $(MODEL_MEASURE)/hold.py
model-hold-tight:
	$(PYTHON) $(MODEL_MEASURE)/hold.py --loss-share 0.002 --stop 0.02 --bursts 5000 \
	  --modulation qpsk 8psk bpsk --jobs 3 --verbose
model-hold-margin:
	$(PYTHON) $(MODEL_MEASURE)/hold_margin.py --bursts 3000
