// The self-modifying program reset after it has patched and run its code.
// Reset puts the original code back in memory, so a micro-op cache line of
// the patched code that survived the reset would be delivered in its place.
// #tb: probe_on_store 1
// #tb: reset_at 1500
// #tb: reset_redirect 0
// #tb: reset_source dec
#include "smc_fence.S"
