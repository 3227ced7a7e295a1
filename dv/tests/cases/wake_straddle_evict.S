// The passes of wake_straddle_fault, each followed by twelve one-line blocks
// in the instruction cache set of the block's first line. They push that
// line out, so the woken stream's own read often misses too and the two
// replies come in either order. Being cached, they also leave D1's last
// delivered instruction more than a queue length of blocks back. The
// erroring line gives DECERR on the beat that holds the second half only.
// #tb: rresp_error 100000000 low decerr
#define PASSES 16
#define EVICT_LINES 12
#include "harness.h"
#include "wake_straddle.h"
