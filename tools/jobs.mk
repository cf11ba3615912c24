# Every job of CI writes <stem>.start when it begins and <stem>.seconds, its wall
# time, when it ends, whatever its exit status, for tools/job_seconds.py.
job_timer = mkdir -p $(dir $(1)) && date +%s > $(1).start && trap 'echo $$(( $$(date +%s) - $$(cat $(1).start) )) > $(1).seconds' EXIT
