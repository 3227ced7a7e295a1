// The fused-pair squash program with the micro-op cache off, so that every
// pair passes the decoder
// #tb: uoc_enable 0
// #tb: count_from @busy_loop 17
// #tb: count_min SQ_OVERRIDE 20
// #tb: override_redirects 1
#include "squash_fused.S"
