"""Placeholders of the build and run commands that make hands to the runners"""

import re
import shlex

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
