// The self-modifying program reset after its code was patched; memory goes
// back to the original code, so a surviving patched line would show
// #tb: probe_on_store 1
// #tb: reset_at 1500
// #tb: reset_redirect 0
// #tb: reset_source dec
#include "smc_fence.S"
