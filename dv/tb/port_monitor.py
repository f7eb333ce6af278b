class MonitorError(AssertionError):
    pass


class PortMonitor:
    """Base of the port monitors: a broken rule is kept in violations and raised at once."""

    label = "port monitor"

    def _violate(self, text):
        self.violations.append(text)
        raise MonitorError(f"{self.label}: {text}")
