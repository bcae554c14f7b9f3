# Lines of the simulator's log that tell a run that started from one that did not build, and its reports.
import re

RUNTIME = re.compile(r"^\s+Time: \d+")
REPORT = re.compile(r"^(ERROR|FATAL): (\S+:\d+): (.*)$")
ERROR_KIND = "ERROR"
