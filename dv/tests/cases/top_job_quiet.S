# ============================================================================
# top_job_quiet.S  The job chain with the DMA done interrupt masked
# ============================================================================

#define JOBS_WITHOUT_INTERRUPTS
#include "top_job_chain.S"
