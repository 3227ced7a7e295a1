// A block served from the micro-op cache up to its last halfword, where a
// 32-bit instruction runs into a line that the L2 answers with SLVERR, so
// the decoder is woken on the faulting instruction. In M-mode the line lies
// past the end of memory. Under Sv39 the next page is first mapped to code
// that jumps to a cached function, and then remapped past the end of memory,
// so the cache path holds that function's lines behind the woken stream.
// #tb: rresp_error 100000000
#include "harness.h"
#include "wake_straddle.h"
