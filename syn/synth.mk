# Synthesis runs with the OpenROAD flow

.PHONY: synth synth-steer
synth: synth-steer

synth-steer:
	sh syn/steer/run.sh
