#define FETCH_ERROR_UPPER 0
#include "fetch_error.inc"
