Known issues
============

Tests that fail, targets not met and features not yet built are listed here, one line each with its reason.

