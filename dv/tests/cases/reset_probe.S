// The call program reset in mid-traffic while a probe is taken in every
// cycle, so the acknowledgements of the last probes before the reset are
// owed over it
// #tb: probe_at_reset 1
// #tb: reset_at 1500
// #tb: reset_source dec
#include "calls.S"
