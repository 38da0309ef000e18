# Stimulus and expected frames come from the model, which also checks the captured frames
PREPARE := python3 $(HERE)/model.py generate --seed 1
ARGS := +model=$(HERE)/model.py
DUT := rcz_tx_build
