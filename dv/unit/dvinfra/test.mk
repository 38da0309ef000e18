# Self-test of the top-level models
SEEDS := 1 2
ARGS := +pcap_check=$(HERE)/../../top/pcap_check.py
