// The footprint program with random probes of program lines, so lines found
// present by the probe can be gone by the time they are fetched
// #tb: probe_rate 50
#include "footprint.S"
