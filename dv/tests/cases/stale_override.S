// Taken overrides on stale ends, which can reach the decoder with the block
// already in flight: a c.li at 0x1000018a (the jr site's old c.jr), an xor at
// 0x10000010 and a sub at 0x1000002c. Each site is run on the taken path
// after the satp switch, then on the other, then on the taken path again.
// Every site must see its stale end corrected once a round. Under ASID 1 each
// site ends in a 32-bit bnez on a0 or a jr through t1, and the two ways in
// (stale_paths.h) give it the other direction or target with another history.
// TAGE and ITTAGE learn that from the history, while the fast prediction
// follows the last outcome, which a few runs on the not-taken path leave not
// taken or on the second target. The sites are trained once more before the
// first round, which would otherwise meet no stale end at its last bnez site.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 18
#define OVERRIDE_SITES A, B, C
#define SITE_COUNT 3
#include "stale_override.h"
