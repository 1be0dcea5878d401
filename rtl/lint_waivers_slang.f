// Options that waive slang warnings, each under its reason
