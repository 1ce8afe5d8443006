# =============================================================================
# __init__.py : top-level cocotb environment
# =============================================================================

from .apb import ApbPort, Completion, as_int
from .clock_generator import ClockGeneratorModel
from .clock_reset import CLOCK_PERIOD_PS, ClockReset
from .pins import AlertDriver, IssueHints, LdoComparators, MonitorCodes
from .regulator import RegulatorConfig, RegulatorModel
from .streams import TelemetrySource, ThermalSource, pack_record
from .top import TopConfig, TopEnv, Trace
from .watchdog import Watchdog, WatchdogExpired

__all__ = [
    "AlertDriver", "ApbPort", "CLOCK_PERIOD_PS", "ClockGeneratorModel", "ClockReset",
    "Completion", "IssueHints", "LdoComparators", "MonitorCodes", "RegulatorConfig", "RegulatorModel", "TelemetrySource",
    "ThermalSource", "TopConfig", "TopEnv", "Trace", "Watchdog", "WatchdogExpired",
    "as_int", "pack_record",
]
