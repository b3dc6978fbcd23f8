"""Entries of the known-failures list, shared by the coverage and mutant scripts."""

KNOWN_FAILURES = "dv/tests/known_failures.list"


def read_known(path=KNOWN_FAILURES):
    """Every entry's name with its reason, empty when the line gives none."""
    entries = {}
    with open(path) as listing:
        for line in listing:
            words = line.split(None, 1)
            if words:
                entries[words[0]] = words[1].strip() if len(words) == 2 else ""
    return entries


def known_with_prefix(prefix, path=KNOWN_FAILURES):
    """Entries named PREFIX:ID that give a reason, keyed by ID."""
    return {name[len(prefix) + 1:]: reason for name, reason in read_known(path).items()
            if name.startswith(prefix + ":") and reason}
