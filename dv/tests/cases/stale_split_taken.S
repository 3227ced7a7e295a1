// Taken overrides at a stale bne whose first halfword is the upper half of an
// addi. Under ASID 1 each site has a bne at B + 0x66 that is taken on one
// path in and not taken on the other (stale_paths.h), and a few runs on the
// other path leave the fast direction not taken. Under ASID 2 a c.addiw at
// B + 0x62, an addi at B + 0x64 and an xor at B + 0x68 hold the same bytes,
// and each site runs on the taken path, where TAGE still says taken. The
// block must go on from the addi to the xor.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 7
// #tb: max_cycles 1000000
#define SITE_STEP 0x100
#define PRELUDE_COUNTS 0, 3, 7, 12, 18, 24
#define OVERRIDE_SITES P0, P1, P2, P3, P4, P5, P6
#define SITE_COUNT 7
#include "stale_split_taken.h"
