#define PAGING_SV48 0
#include "page_split.inc"
