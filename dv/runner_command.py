"""Placeholders of the build and run commands that make hands to the runners"""

import os
import re
import shlex
import signal
import time

PLACEHOLDER = re.compile(r"\{(\w+)\}")


def fill_command(template, **values):
    """Put each value in place of its {name} in a command.

    A list or tuple, such as the plusargs, is quoted for the shell and joined
    with spaces. A name with no value is an error, because a command left with
    a placeholder in it would run with the wrong arguments.
    """
    def value(match):
        name = match.group(1)
        if name not in values:
            raise ValueError(f"no value for {{{name}}} in the command: {template}")
        given = values[name]
        if isinstance(given, (list, tuple)):
            return " ".join(shlex.quote(str(word)) for word in given)
        return str(given)

    return PLACEHOLDER.sub(value, template)


def wait_with_usage(process, start, limit):
    """Wait for a command started at start (monotonic seconds), killing its process group
    past the limit; return its exit code (None past the limit) and CPU seconds.

    wait4 is used because its usage counts the command's children too.
    """
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            break
        if time.monotonic() - start > limit:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            code = None
            break
        time.sleep(0.1)
    process.returncode = code if code is not None else -signal.SIGKILL
    return code, usage.ru_utime + usage.ru_stime
