# behavioural models of the platform memory macros
