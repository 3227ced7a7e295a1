// An ITTAGE override on a stale 32-bit jr at 0x1000080a that keeps the
// c.bnez there. The add at 0x1000080c runs past the stale end and is
// corrected, so it must follow the c.bnez in the block.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 6
#define OVERRIDE_SITES G
#define SITE_COUNT 1
#include "stale_override.h"
