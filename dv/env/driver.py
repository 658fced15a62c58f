from .firmware import *  # noqa: F401,F403
from .firmware import CommandRefused, FirmwareDriver  # noqa: F401
