// Taken overrides on stale ends behind a c.add: an xor at 0x10000f82 and one
// at 0x1000137a, where the old code had a bnez. Each site is run on the taken
// path after the satp switch, then on the other, then on the taken path again
// with its lines in the micro-op cache. Every site must see its stale end
// corrected once a round.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 12
#define OVERRIDE_SITES D, E
#define SITE_COUNT 2
#include "stale_override.h"
