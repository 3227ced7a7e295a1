// The early-wake program with random probes and slow L2 replies, so that a
// head found present is often gone when it is fetched, while the decoder
// still holds an older tail waiting for its line and younger work behind it
// #tb: probe_rate 100
// #tb: axi_delay 30 60
#include "footprint_wake.S"
