"""Entry point of ``python -m ampmodel``."""

import sys

from .cli import main

sys.exit(main())
