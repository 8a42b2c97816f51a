# How Poppy reports in its log, for the scripts that judge a run from it
# (dv/mutants/run.sh). Extended regular expressions, matched at a line's start.

# A failed check: $error, $fatal, a failed assertion or the bench watchdog
SIM_CHECK_FAILED='^(ERROR|FATAL): '

# A compile error, naming its file first
SIM_BUILD_ERROR='^([^ ]+):[0-9]+: error: '

# A note or warning of the compiler, which the run may print before it starts
SIM_BUILD_NOTE='^[^ ]+: (note|warning): '
