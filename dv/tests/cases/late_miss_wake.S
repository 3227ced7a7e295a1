// The early-wake program with random probes and slow L2 replies, so heads
// found present vanish while the decoder holds older and younger work
// #tb: probe_rate 100
// #tb: axi_delay 30 60
#include "footprint_wake.S"
