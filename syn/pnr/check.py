"""Pass or fail one routed unit from the sign-off figures of the layout."""

import sys

REQUIRED = [
    "slack setup WC",
    "slack hold WC",
    "slack setup BC",
    "slack hold BC",
    "nets_routed",
    "nets_unrouted",
    "router_drc",
]

# reported, not judged
FIGURES = [
    "hold_buffers",
    "insertion latest",
    "insertion earliest",
    "output latest",
    "output earliest",
    "input latest",
]


def main():
    unit, path = sys.argv[1], sys.argv[2]
    figures = {}
    try:
        with open(path) as signoff:
            for line in signoff:
                words = line.split()
                if not words:
                    continue
                figures[" ".join(words[:-1])] = float(words[-1])
    except (OSError, ValueError) as error:
        print(f"{unit}: sign-off figures unreadable: {error}")
        return 1

    missing = [name for name in REQUIRED + FIGURES if name not in figures]
    if missing:
        print(f"{unit}: sign-off figures missing: {', '.join(missing)}")
        return 1

    failures = [name for name in REQUIRED if name.startswith("slack") and figures[name] < 0]
    if figures["nets_unrouted"] > 0:
        failures.append("nets_unrouted")
    if figures["router_drc"] > 0:
        failures.append("router_drc")

    summary = ", ".join(f"{name} {figures[name]:g}" for name in REQUIRED + FIGURES)
    verdict = "FAIL " + " ".join(failures) if failures else "pass"
    print(f"{unit}: {verdict}: {summary}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
